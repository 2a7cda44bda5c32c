// =============================================================================
// hd_age_walk_chk.sv: list walk assertions
// =============================================================================

module hd_age_walk_chk
  import hd_pkg::*;
#(
    parameter int WALKS = 8,
    parameter int WALK_W = 3,
    parameter int LINE_COUNT_W = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start,
    input logic                    room,
    input logic                    rsp_valid,
    input logic                    rsp_keep,
    input logic [      WALK_W-1:0] rsp_walk,
    input logic [       WALKS-1:0] pending,
    input logic [LINE_COUNT_W-1:0] line_count,
    input logic [             2:0] start_tail_fill,
    input logic                    tail_valid,
    input logic                    tail_done,
    input logic [             2:0] tail_fill,
    input logic [             2:0] line_word,
    input logic                    serving_tail,
    input logic                    from_tail,
    input logic                    source_last
);

  a_start_room :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> room)
  else $error("walk started with none free");

  a_rsp_pending :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> pending[rsp_walk])
  else $error("block response for a walk with no read in flight");

  a_line_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_keep |-> 32'(line_count) < WALKS)
  else $error("block response with the line queue full");

  a_tail_free :
  assert property (@(posedge clk) disable iff (!rst_n) start && start_tail_fill != '0 |-> !tail_valid)
  else $error("tail handed to the walks with the tail register taken");

  a_tail_done :
  assert property (@(posedge clk) disable iff (!rst_n) tail_done |-> tail_valid)
  else $error("tail register emptied while empty");

  a_from_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      from_tail == (line_word == 3'd1 ? tail_valid : serving_tail))
  else $error("registered entry source differs from the word count");

  a_source_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      source_last == (line_word == (from_tail ? tail_fill : 3'(TIMER_BLOCK_ENTRIES))))
  else $error("registered last entry differs from the word count");

endmodule

bind hd_age_walk hd_age_walk_chk #(
    .WALKS       (WALKS),
    .WALK_W      (WALK_W),
    .LINE_COUNT_W(LINE_COUNT_W)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .start          (start),
    .room           (room),
    .rsp_valid      (rsp_valid),
    .rsp_keep       (rsp_keep),
    .rsp_walk       (rsp_walk),
    .pending        (pending),
    .line_count     (line_count),
    .start_tail_fill(start_tail_fill),
    .tail_valid     (tail_valid),
    .tail_done      (tail_done),
    .tail_fill      (tail_fill),
    .line_word      (line_word),
    .serving_tail   (serving_tail),
    .from_tail      (from_tail),
    .source_last    (source_last)
);
