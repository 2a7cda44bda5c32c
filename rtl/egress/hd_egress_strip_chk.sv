// =============================================================================
// hd_egress_strip_chk.sv: payload removal input assertions
// =============================================================================

module hd_egress_strip_chk
  import hd_pkg::*;
#(
    parameter int BEATS_W = 9
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic               in_last,
    input logic               in_strip,
    input logic [BEATS_W-1:0] in_index,
    input logic               in_ipv6,
    input logic [        7:0] in_payload_offset
);

  logic               take;
  logic               in_frame;
  logic [BEATS_W-1:0] next_index;
  logic               frame_strip;
  logic               frame_ipv6;
  logic [        7:0] frame_offset;

  assign take = in_valid && in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
    end else if (take) begin
      in_frame <= !in_last;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      next_index   <= in_index + 1'b1;
      frame_strip  <= in_strip;
      frame_ipv6   <= in_ipv6;
      frame_offset <= in_payload_offset;
    end
  end

  // Beats of a frame
  a_first_index :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_frame |-> in_index == '0)
  else $error("frame starts at beat %0d", in_index);

  a_next_index :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_frame |-> in_index == next_index)
  else $error("beat %0d follows beat %0d", in_index, next_index - 1'b1);

  a_frame_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_frame |-> {in_strip, in_ipv6, in_payload_offset} ==
      {frame_strip, frame_ipv6, frame_offset})
  else $error("strip fields change within a frame");

  // Stripped headers
  a_offset_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_strip |-> in_payload_offset != '0 &&
      9'(in_payload_offset) <= 9'(MAX_HEADER_BYTES))
  else $error("payload offset %0d outside the header", in_payload_offset);

endmodule

bind hd_egress_strip hd_egress_strip_chk #(
    .BEATS_W(BEATS_W)
) u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .in_valid         (in_valid),
    .in_ready         (in_ready),
    .in_last          (in_last),
    .in_strip         (in_strip),
    .in_index         (in_index),
    .in_ipv6          (in_ipv6),
    .in_payload_offset(in_payload_offset)
);
