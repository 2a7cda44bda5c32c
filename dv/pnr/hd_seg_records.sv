// =============================================================================
// hd_seg_records.sv: routed frame records behind the RTL ports
// =============================================================================

// The records are laid out with the 4,096 chunks of the seg tests. Their
// netlist, renamed hd_seg_records_routed for these runs, takes the RTL's place
// through this shell, which stops a build at any other size.
module hd_seg_records
  import hd_pkg::*;
  import hd_seg_pkg::*;
#(
    parameter int CHUNK_BITS = CHUNK_W
) (
    input  logic                     clk,
    // Records and next frames, written by the holder pipeline
    input  logic                     record_write,
    input  logic       [CHUNK_W-1:0] record_chunk,
    input  seg_frame_t               record,
    input  logic                     next_write,
    input  logic       [CHUNK_W-1:0] next_chunk,
    input  logic       [CHUNK_W-1:0] next_frame,
    input  logic                     record_read,
    input  logic       [CHUNK_W-1:0] record_read_chunk,
    output seg_frame_t               record_read_data,
    output logic       [CHUNK_W-1:0] next_read_data,
    // Chunk links, written by the copy
    input  logic                     link_write,
    input  logic       [CHUNK_W-1:0] link_chunk,
    input  logic       [CHUNK_W-1:0] link_next,
    input  logic                     link_read,
    input  logic       [CHUNK_W-1:0] link_read_chunk,
    output logic       [CHUNK_W-1:0] link_read_data
);

  localparam int ROUTED_CHUNK_BITS = 12;

  if (CHUNK_BITS != ROUTED_CHUNK_BITS) begin : g_size
    $fatal(1, "hd_seg_records was routed with CHUNK_BITS %0d", ROUTED_CHUNK_BITS);
  end

  hd_seg_records_routed u_routed (
      .clk              (clk),
      .record_write     (record_write),
      .record_chunk     (record_chunk),
      .record           (record),
      .next_write       (next_write),
      .next_chunk       (next_chunk),
      .next_frame       (next_frame),
      .record_read      (record_read),
      .record_read_chunk(record_read_chunk),
      .record_read_data (record_read_data),
      .next_read_data   (next_read_data),
      .link_write       (link_write),
      .link_chunk       (link_chunk),
      .link_next        (link_next),
      .link_read        (link_read),
      .link_read_chunk  (link_read_chunk),
      .link_read_data   (link_read_data)
  );

endmodule
