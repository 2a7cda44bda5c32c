// =============================================================================
// hd_age_lines_chk.sv: block write queue assertions
// =============================================================================

module hd_age_lines_chk
  import hd_pkg::*;
#(
    parameter int DEPTH = 8
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        append_valid,
    input logic [TIMER_BLOCK_W-1:0]                    append_block,
    input logic [        DEPTH-1:0]                    valid,
    input logic [        DEPTH-1:0][TIMER_BLOCK_W-1:0] block,
    input logic                                        tail_taken
);

  logic queued;

  always_comb begin
    queued = 1'b0;
    for (int index = 0; index < DEPTH; index++) begin
      if (valid[index] && block[index] == append_block) begin
        queued = 1'b1;
      end
    end
  end

  // A block is written once per use, and it is freed only after its walk,
  // which waits for its line to leave
  a_one_line_per_block :
  assert property (@(posedge clk) disable iff (!rst_n) append_valid |-> !queued)
  else $error("two queued lines of one block");

  a_append_room :
  assert property (@(posedge clk) disable iff (!rst_n) append_valid |-> !tail_taken)
  else $error("block line queued in a full queue");

endmodule

bind hd_age_lines hd_age_lines_chk #(
    .DEPTH(DEPTH)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .append_valid(append_valid),
    .append_block(append_block),
    .valid       (valid),
    .block       (block),
    .tail_taken  (valid[tail])
);
