// =============================================================================
// hd_seg_chunks.sv: routed chunk allocator behind the RTL ports
// =============================================================================

// The allocator is laid out at its full size of 262,144 chunks. Its netlist,
// renamed hd_seg_chunks_routed for these runs, takes the RTL's place through
// this shell, which stops a build at any other size.
module hd_seg_chunks
  import hd_pkg::*;
  import hd_seg_pkg::*;
#(
    parameter int CHUNK_BITS = CHUNK_W
) (
    input  logic               clk,
    input  logic               rst_n,
    output logic               ready,
    // Allocation
    output logic               alloc_valid,
    output logic [CHUNK_W-1:0] alloc_chunk,
    input  logic               alloc_take,
    // Free
    input  logic               free_valid,
    output logic               free_ready,
    input  logic [CHUNK_W-1:0] free_chunk,
    // Region in use, a multiple of 64 chunks
    input  logic [  CHUNK_W:0] limit,
    // Free chunks of the whole table and of the region
    output logic [  CHUNK_W:0] free_count,
    output logic [  CHUNK_W:0] region_free_count
);

  localparam int ROUTED_CHUNK_BITS = 18;

  if (CHUNK_BITS != ROUTED_CHUNK_BITS) begin : g_size
    $fatal(1, "hd_seg_chunks was routed with CHUNK_BITS %0d", ROUTED_CHUNK_BITS);
  end

  hd_seg_chunks_routed u_routed (
      .clk              (clk),
      .rst_n            (rst_n),
      .ready            (ready),
      .alloc_valid      (alloc_valid),
      .alloc_chunk      (alloc_chunk),
      .alloc_take       (alloc_take),
      .free_valid       (free_valid),
      .free_ready       (free_ready),
      .free_chunk       (free_chunk),
      .limit            (limit),
      .free_count       (free_count),
      .region_free_count(region_free_count)
  );

endmodule
