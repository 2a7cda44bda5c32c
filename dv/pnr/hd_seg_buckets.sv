// =============================================================================
// hd_seg_buckets.sv: routed holder buckets behind the RTL ports
// =============================================================================

// The buckets are laid out with the 256 holders of the seg tests. Their
// netlist, renamed hd_seg_buckets_routed for these runs, takes the RTL's place
// through this shell, which stops a build at any other size.
module hd_seg_buckets
  import hd_pkg::*;
  import hd_seg_pkg::*;
#(
    parameter int HOLDER_BITS = HOLDER_W
) (
    input  logic                          clk,
    input  logic                          rst_n,
    output logic                          ready,
    // Moves
    input  logic                          move_valid,
    output logic                          move_ready,
    input  seg_move_t                     move,
    output logic      [              4:0] move_count,
    // Victims
    input  logic                          take_request,
    input  logic      [      EVICT_W-1:0] take_tag,
    output logic                          take_valid,
    output logic      [      EVICT_W-1:0] take_done_tag,
    output logic      [     HOLDER_W-1:0] take_holder,
    output logic      [HOLDER_BUCKET_W:0] take_chunks,
    output logic                          any_holder,
    output logic      [HOLDER_BUCKET_W:0] largest_chunks
);

  localparam int ROUTED_HOLDER_BITS = 8;

  if (HOLDER_BITS != ROUTED_HOLDER_BITS) begin : g_size
    $fatal(1, "hd_seg_buckets was routed with HOLDER_BITS %0d", ROUTED_HOLDER_BITS);
  end

  hd_seg_buckets_routed u_routed (
      .clk           (clk),
      .rst_n         (rst_n),
      .ready         (ready),
      .move_valid    (move_valid),
      .move_ready    (move_ready),
      .move          (move),
      .move_count    (move_count),
      .take_request  (take_request),
      .take_tag      (take_tag),
      .take_valid    (take_valid),
      .take_done_tag (take_done_tag),
      .take_holder   (take_holder),
      .take_chunks   (take_chunks),
      .any_holder    (any_holder),
      .largest_chunks(largest_chunks)
  );

endmodule
