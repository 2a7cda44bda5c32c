// =============================================================================
// hd_age_wheel_chk.sv: tick list and walk assertions
// =============================================================================

module hd_age_wheel_chk
  import hd_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              clearing,
    input logic              op_a_append,
    input logic              op_a_detach,
    input logic [TICK_W-1:0] op_a_tick,
    input logic [TICK_W-1:0] position,
    input logic              walk_read_valid,
    input logic [       3:0] walk_wait,
    input logic              line_valid,
    input logic              walk_read_pending,
    input logic              fire,
    input logic              walker_idle
);

  // An entry never joins the list that fired last, which is being walked
  a_append_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) op_a_append |-> op_a_tick != position)
  else $error("entry appended to the tick being walked");

  a_detach_next :
  assert property (@(posedge clk) disable iff (!rst_n) op_a_detach |-> op_a_tick == position + 1'b1)
  else $error("detach of a tick other than the next");

  a_one_op :
  assert property (@(posedge clk) disable iff (!rst_n) !(op_a_append && op_a_detach))
  else $error("append and detach in one cycle");

  a_fire_idle :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> walker_idle && !clearing)
  else $error("tick fired during a walk or a clear");

  a_walk_single :
  assert property (@(posedge clk) disable iff (!rst_n) walk_read_pending |-> !line_valid)
  else $error("block read issued with a line still held");

  a_walk_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(walk_read_valid) |-> walk_wait == '0)
  else $error("list read before its appended entries were written");

endmodule

bind hd_age_wheel hd_age_wheel_chk u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .clearing         (clearing),
    .op_a_append      (op_a_append),
    .op_a_detach      (op_a_detach),
    .op_a_tick        (op_a_tick),
    .position         (position),
    .walk_read_valid  (walk_read_valid),
    .walk_wait        (walk_wait),
    .line_valid       (line_valid),
    .walk_read_pending(walk_read_pending),
    .fire             (fire),
    .walker_idle      (walker_idle)
);
