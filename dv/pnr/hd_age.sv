// =============================================================================
// hd_age.sv: routed aging netlist behind the RTL ports
// =============================================================================

// The routed netlist of hd_age has its interfaces as flat ports, so a netlist
// run of the aging tests puts this module in the RTL's place and renames the
// netlist's module hd_age_routed.
module hd_age
  import hd_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic    [TIME_W-1:0] time_ns,
    input hd_cfg_t              cfg,
    input logic    [LOAD_W-1:0] load_number,

    // Table clear
    input  logic clear_start,
    output logic clear_busy,

    hd_teardown_if.dst  teardown,
    hd_event_if.src     event_out,
    hd_slot_note_if.dst slot_note,
    hd_slot_task_if.src slot_task,
    hd_ctl_done_if.dst  ctl_done_ftab,
    hd_ctl_done_if.dst  ctl_done_bind,
    hd_mem_if.client    mem,
    hd_ret_age_if.age   ret_age,

    output logic [    LOAD_W-1:0] load_floor,
    output logic [RET_TICK_W-1:0] ret_tick,

    output logic stat_flow_end,
    output logic stat_entry_lost,
    output logic stat_expiry_task,
    output logic stat_renumber_task
);

  hd_age_routed u_routed (
      .clk                  (clk),
      .rst_n                (rst_n),
      .time_ns              (time_ns),
      .cfg                  (cfg),
      .load_number          (load_number),
      .clear_start          (clear_start),
      .clear_busy           (clear_busy),
      .load_floor           (load_floor),
      .ret_tick             (ret_tick),
      .stat_flow_end        (stat_flow_end),
      .stat_entry_lost      (stat_entry_lost),
      .stat_expiry_task     (stat_expiry_task),
      .stat_renumber_task   (stat_renumber_task),
      .\teardown.valid      (teardown.valid),
      .\teardown.notice     (teardown.notice),
      .\teardown.ready      (teardown.ready),
      .\event_out.valid     (event_out.valid),
      .\event_out.event_rec (event_out.event_rec),
      .\event_out.ready     (event_out.ready),
      .\slot_note.valid     (slot_note.valid),
      .\slot_note.note      (slot_note.note),
      .\slot_note.ready     (slot_note.ready),
      .\slot_note.stamp     (slot_note.stamp),
      .\slot_task.valid     (slot_task.valid),
      .\slot_task.req       (slot_task.req),
      .\slot_task.ready     (slot_task.ready),
      .\ctl_done_ftab.valid (ctl_done_ftab.valid),
      .\ctl_done_ftab.done  (ctl_done_ftab.done),
      .\ctl_done_bind.valid (ctl_done_bind.valid),
      .\ctl_done_bind.done  (ctl_done_bind.done),
      .\mem.req_valid       (mem.req_valid),
      .\mem.req             (mem.req),
      .\mem.req_ready       (mem.req_ready),
      .\mem.rsp_valid       (mem.rsp_valid),
      .\mem.rsp             (mem.rsp),
      .\mem.rsp_ready       (mem.rsp_ready),
      .\ret_age.valid       (ret_age.valid),
      .\ret_age.rel         (ret_age.rel),
      .\ret_age.ready       (ret_age.ready)
  );

endmodule
