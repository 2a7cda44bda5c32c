// =============================================================================
// ftab_flat.sv: hd_ftab with flat ports for a prebuilt part
// =============================================================================

module ftab_flat
  import hd_pkg::*;
#(
    parameter int HALF_SET_BITS  = 6,
    parameter int FP_BUCKET_BITS = BUCKET_BITS
) (
    input  logic            clk,
    input  logic            rst_n,
    input  hd_cfg_t         cfg,
    input  logic            ctx_req_valid,
    output logic            ctx_req_ready,
    input  hd_ctx_req_t     ctx_req,
    output logic            ctx_dlv_valid,
    output hd_ctx_dlv_t     ctx_dlv,
    input  logic            wb_req_valid,
    output logic            wb_req_ready,
    input  hd_ftab_wb_t     wb_req,
    output logic            wb_rsp_valid,
    output hd_ftab_wb_rsp_t wb_rsp,
    input  logic            task0_valid,
    output logic            task0_ready,
    input  hd_slot_task_t   task0_req,
    input  logic            task1_valid,
    output logic            task1_ready,
    input  hd_slot_task_t   task1_req,
    output logic            control_valid,
    input  logic            control_ready,
    output hd_lookup_t      control_req,
    output logic            ctl_done_valid,
    output hd_ctl_done_t    ctl_done,
    output logic            ctx_mem_req_valid,
    input  logic            ctx_mem_req_ready,
    output hd_mem_req_t     ctx_mem_req,
    input  logic            ctx_mem_rsp_valid,
    output logic            ctx_mem_rsp_ready,
    input  hd_mem_rsp_t     ctx_mem_rsp,
    output logic            table_mem_req_valid,
    input  logic            table_mem_req_ready,
    output hd_mem_req_t     table_mem_req,
    input  logic            table_mem_rsp_valid,
    output logic            table_mem_rsp_ready,
    input  hd_mem_rsp_t     table_mem_rsp,
    output logic            event_valid,
    input  logic            event_ready,
    output hd_event_t       event_rec,
    output logic            note_valid,
    input  logic            note_ready,
    output hd_slot_note_t   note,
    input  logic [TIMER_STAMP_W-1:0] note_stamp,
    input  logic            clear_start,
    output logic            clear_busy,
    output logic            stat_insert,
    output logic            stat_remove,
    output logic            stat_table_full,
    output logic            stat_refused_insert,
    output logic            stat_half_open_hit,
    output logic            stat_untracked,
    input  logic [TIME_W-1:0] time_ns,
    input  logic [LOAD_W-1:0] load_number,
    output logic            stat_park_refused
);

  hd_ctx_req_if ctx_req_port ();
  hd_ctx_dlv_if ctx_dlv_port ();
  hd_ftab_wb_if wb_port ();
  hd_slot_task_if slot_task_port[2] ();
  hd_lookup_if control_port ();
  hd_ctl_done_if ctl_done_port ();
  hd_mem_if mem_ctx_port ();
  hd_mem_if mem_table_port ();
  hd_event_if event_port ();
  hd_slot_note_if note_port ();

  // Request ports
  assign ctx_req_port.valid = ctx_req_valid;
  assign ctx_req_port.req = ctx_req;
  assign ctx_req_ready = ctx_req_port.ready;
  assign ctx_dlv_valid = ctx_dlv_port.valid;
  assign ctx_dlv = ctx_dlv_port.dlv;
  assign wb_port.req_valid = wb_req_valid;
  assign wb_port.req = wb_req;
  assign wb_req_ready = wb_port.req_ready;
  assign wb_rsp_valid = wb_port.rsp_valid;
  assign wb_rsp = wb_port.rsp;
  assign slot_task_port[0].valid = task0_valid;
  assign slot_task_port[0].req = task0_req;
  assign task0_ready = slot_task_port[0].ready;
  assign slot_task_port[1].valid = task1_valid;
  assign slot_task_port[1].req = task1_req;
  assign task1_ready = slot_task_port[1].ready;
  assign control_valid = control_port.valid;
  assign control_req = control_port.req;
  assign control_port.ready = control_ready;
  assign ctl_done_valid = ctl_done_port.valid;
  assign ctl_done = ctl_done_port.done;

  // Memory ports
  assign ctx_mem_req_valid = mem_ctx_port.req_valid;
  assign ctx_mem_req = mem_ctx_port.req;
  assign mem_ctx_port.req_ready = ctx_mem_req_ready;
  assign mem_ctx_port.rsp_valid = ctx_mem_rsp_valid;
  assign mem_ctx_port.rsp = ctx_mem_rsp;
  assign ctx_mem_rsp_ready = mem_ctx_port.rsp_ready;
  assign table_mem_req_valid = mem_table_port.req_valid;
  assign table_mem_req = mem_table_port.req;
  assign mem_table_port.req_ready = table_mem_req_ready;
  assign mem_table_port.rsp_valid = table_mem_rsp_valid;
  assign mem_table_port.rsp = table_mem_rsp;
  assign table_mem_rsp_ready = mem_table_port.rsp_ready;

  // Events and notices
  assign event_valid = event_port.valid;
  assign event_rec = event_port.event_rec;
  assign event_port.ready = event_ready;
  assign note_valid = note_port.valid;
  assign note = note_port.note;
  assign note_port.ready = note_ready;
  assign note_port.stamp = note_stamp;

  hd_ftab #(
      .HALF_SET_BITS (HALF_SET_BITS),
      .FP_BUCKET_BITS(FP_BUCKET_BITS),
      .SLOT_SOURCES  (2)
  ) u_ftab (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .ctx_req           (ctx_req_port),
      .ctx_dlv           (ctx_dlv_port),
      .wb                (wb_port),
      .slot_task         (slot_task_port),
      .control           (control_port),
      .ctl_done          (ctl_done_port),
      .mem_ctx           (mem_ctx_port),
      .mem_table         (mem_table_port),
      .event_out         (event_port),
      .slot_note         (note_port),
      .clear_start       (clear_start),
      .clear_busy        (clear_busy),
      .stat_insert       (stat_insert),
      .stat_remove       (stat_remove),
      .stat_table_full   (stat_table_full),
      .stat_refused_insert(stat_refused_insert),
      .stat_half_open_hit(stat_half_open_hit),
      .stat_untracked    (stat_untracked),
      .time_ns           (time_ns),
      .load_number       (load_number),
      .stat_park_refused (stat_park_refused)
  );

endmodule
