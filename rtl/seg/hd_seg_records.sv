// =============================================================================
// hd_seg_records.sv: frame records, next frames and chunk links
// =============================================================================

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

  localparam int CHUNK_COUNT = 1 << CHUNK_BITS;

  hd_ram_1r1w #(
      .WIDTH($bits(seg_frame_t)),
      .DEPTH(CHUNK_COUNT)
  ) u_records (
      .clk          (clk),
      .write_enable (record_write),
      .write_address(record_chunk[CHUNK_BITS-1:0]),
      .write_data   (record),
      .read_enable  (record_read),
      .read_address (record_read_chunk[CHUNK_BITS-1:0]),
      .read_data    (record_read_data)
  );

  hd_ram_1r1w #(
      .WIDTH(CHUNK_W),
      .DEPTH(CHUNK_COUNT)
  ) u_next (
      .clk          (clk),
      .write_enable (next_write),
      .write_address(next_chunk[CHUNK_BITS-1:0]),
      .write_data   (next_frame),
      .read_enable  (record_read),
      .read_address (record_read_chunk[CHUNK_BITS-1:0]),
      .read_data    (next_read_data)
  );

  hd_ram_1r1w #(
      .WIDTH(CHUNK_W),
      .DEPTH(CHUNK_COUNT)
  ) u_links (
      .clk          (clk),
      .write_enable (link_write),
      .write_address(link_chunk[CHUNK_BITS-1:0]),
      .write_data   (link_next),
      .read_enable  (link_read),
      .read_address (link_read_chunk[CHUNK_BITS-1:0]),
      .read_data    (link_read_data)
  );

endmodule
