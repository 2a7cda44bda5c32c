// =============================================================================
// hd_age_lines_chk.sv: block write queue assertions
// =============================================================================

module hd_age_lines_chk #(
    parameter int DEPTH      = 8,
    parameter int LINE_BYTES = 64
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [     DEPTH-1:0] match,
    input logic                  allocate,
    input logic                  tail_taken,
    input logic                  line_valid,
    input logic [LINE_BYTES-1:0] line_strobe
);

  a_one_line_per_block :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match))
  else $error("two queued lines of one block");

  a_allocate_room :
  assert property (@(posedge clk) disable iff (!rst_n) allocate |-> !tail_taken)
  else $error("block line allocated in a full queue");

  a_line_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) line_valid |-> line_strobe != '0)
  else $error("block line without a strobe");

endmodule

bind hd_age_lines hd_age_lines_chk #(
    .DEPTH     (DEPTH),
    .LINE_BYTES(hd_pkg::LINE_BYTES)
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .match      (match),
    .allocate   (allocate),
    .tail_taken (valid[tail]),
    .line_valid (line_valid),
    .line_strobe(line_strobe)
);
