// =============================================================================
// hd_age_wheel_chk.sv: tick list and walk assertions
// =============================================================================

module hd_age_wheel_chk
  import hd_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              clearing,
    input logic              take_append,
    input logic [TICK_W-1:0] arm_distance,
    input logic              take_detach,
    input logic [TICK_W-1:0] take_tick,
    input logic [TICK_W-1:0] position,
    input logic              fire,
    input logic              walk_room,
    input logic              walk_start,
    input logic              op_b_valid,
    input logic              op_b_append,
    input logic [       2:0] tail_fill,
    input logic              line_push,
    input logic              complete
);

  // An entry never joins the list that fired last, which is being walked
  a_append_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) take_append |-> take_tick != position)
  else $error("entry appended to the tick being walked");

  a_distance :
  assert property (@(posedge clk) disable iff (!rst_n) take_append |-> arm_distance != '0)
  else $error("entry armed at the tick being walked");

  a_detach_next :
  assert property (@(posedge clk) disable iff (!rst_n) take_detach |-> take_tick == position + 1'b1)
  else $error("detach of a tick other than the next");

  a_one_op :
  assert property (@(posedge clk) disable iff (!rst_n) !(take_append && take_detach))
  else $error("append and detach in one cycle");

  a_fire_room :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> walk_room && !clearing)
  else $error("tick fired with no free walk or during a clear");

  // The fire time after the next is summed over the two cycles after a fire
  a_fire_apart :
  assert property (@(posedge clk) disable iff (!rst_n) fire |=> !fire [* 2])
  else $error("ticks fired less than three cycles apart");

  a_walk_room :
  assert property (@(posedge clk) disable iff (!rst_n) walk_start |-> walk_room)
  else $error("list detached with no free walk");

  // The seventh entry completes the block, so a tail holds at most six
  a_tail_fill :
  assert property (@(posedge clk) disable iff (!rst_n) op_b_valid |-> tail_fill <= 3'(TIMER_BLOCK_ENTRIES - 1))
  else $error("tail block holds more than six entries");

  a_line_complete :
  assert property (@(posedge clk) disable iff (!rst_n) line_push |-> op_b_valid && op_b_append && complete)
  else $error("block line queued by an append that does not complete its block");

endmodule

bind hd_age_wheel hd_age_wheel_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clearing    (clearing),
    .take_append (take_append),
    .arm_distance(arm_distance),
    .take_detach (take_detach),
    .take_tick   (take_tick),
    .position    (position),
    .fire        (fire),
    .walk_room   (walk_room),
    .walk_start  (walk_start),
    .op_b_valid  (op_b_valid),
    .op_b_append (op_b_append),
    .tail_fill   (head.tail),
    .line_push   (write_push),
    .complete    (complete)
);
