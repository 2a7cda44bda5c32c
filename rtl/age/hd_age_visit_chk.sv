// =============================================================================
// hd_age_visit_chk.sv: visit register assertions
// =============================================================================

module hd_age_visit_chk #(
    parameter int VISITS  = 64,
    parameter int VISIT_W = 6
) (
    input logic               clk,
    input logic               rst_n,
    input logic [ VISITS-1:0] busy,
    input logic [ VISITS-1:0] task_pending,
    input logic [ VISITS-1:0] task_wait,
    input logic [ VISITS-1:0] arm_pending,
    input logic [ VISITS-1:0] release_wait,
    input logic               hold_valid,
    input logic [VISIT_W-1:0] hold_visit
);

  a_waiting_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((task_pending | task_wait | arm_pending | release_wait) & ~busy) == '0)
  else $error("visit waits for its task, arm or releases while free");

  a_hold_busy :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid |-> busy[hold_visit])
  else $error("arm held for a free visit");

endmodule

bind hd_age_visit hd_age_visit_chk #(
    .VISITS (VISITS),
    .VISIT_W(VISIT_W)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .busy        (busy),
    .task_pending(task_pending),
    .task_wait   (task_wait),
    .arm_pending (arm_pending),
    .release_wait(release_wait),
    .hold_valid  (hold_valid),
    .hold_visit  (hold_visit)
);
