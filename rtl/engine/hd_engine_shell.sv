// =============================================================================
// hd_engine_shell.sv: interface side of the engine sub-block
// =============================================================================

module hd_engine_shell
  import hd_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic    [  ENGINE_W-1:0] engine_index,
    input hd_cfg_t                  cfg,
    input logic    [    TIME_W-1:0] time_ns,
    input logic    [    LOAD_W-1:0] load_number,
    input logic    [RET_TICK_W-1:0] ret_tick,

    // Tasks and contexts
    hd_task_if.dst    task_in,
    hd_ctx_dlv_if.dst dlv_in,
    hd_wb_done_if.dst wb_done_in,
    hd_snap_if.engine snap,

    // Frame store
    hd_desc_rd_if.client  desc_rd,
    hd_frame_rd_if.client frame_rd,

    // Results
    hd_cpl_if.src   cpl_out,
    hd_hit_if.src   hit_out,
    hd_event_if.src event_out,

    // Automaton image
    hd_load_if.dst load_in,

    // Segment store
    hd_seg_hold_if.tcp seg_hold,
    hd_seg_flow_if.tcp seg_flow,
    hd_seg_dlv_if.lane seg_dlv,

    // Retained store
    hd_ret_req_if.tcp ret_req,

    // Status and counters
    output logic       idle,
    output logic       stat_out_of_window,
    output logic       stat_retransmit,
    output logic       stat_untracked,
    output logic       stat_held_drop,
    output logic [1:0] stat_hits,
    output logic       stat_ack_ahead,
    output logic       stat_stripped,
    output logic       stat_slide,
    output logic       stat_window_drop,
    output logic       stat_full_drop,
    output logic       stat_parked_drop,
    output logic       stat_early_drop,
    output logic       stat_syn_data,
    output logic       stat_synack_drop
);

  hd_engine_hard u_hard (
      .clk                (clk),
      .rst_n              (rst_n),
      .engine_index       (engine_index),
      .cfg                (cfg),
      .time_ns            (time_ns),
      .load_number        (load_number),
      .ret_tick           (ret_tick),
      .task_valid         (task_in.valid),
      .task_entry         (task_in.task_entry),
      .dlv_valid          (dlv_in.valid),
      .dlv                (dlv_in.dlv),
      .wb_done_valid      (wb_done_in.valid),
      .wb_done            (wb_done_in.done),
      .snap_req_valid     (snap.req_valid),
      .snap_req_ready     (snap.req_ready),
      .snap_req_engine    (snap.req_engine),
      .snap_req_cell      (snap.req_cell),
      .snap_rsp_valid     (snap.rsp_valid),
      .snap_rsp           (snap.rsp),
      .snap_job_valid     (snap.job_valid),
      .snap_job_cell      (snap.job_cell),
      .snap_job_end       (snap.job_end),
      .desc_req_valid     (desc_rd.req_valid),
      .desc_req_ready     (desc_rd.req_ready),
      .desc_req_handle    (desc_rd.req_handle),
      .desc_rsp_valid     (desc_rd.rsp_valid),
      .desc_rsp_handle    (desc_rd.rsp_handle),
      .desc_rsp_desc      (desc_rd.rsp_desc),
      .frame_req_valid    (frame_rd.req_valid),
      .frame_req_ready    (frame_rd.req_ready),
      .frame_req_page     (frame_rd.req_page),
      .frame_req_beat     (frame_rd.req_beat),
      .frame_rsp_valid    (frame_rd.rsp_valid),
      .frame_rsp_data     (frame_rd.rsp_data),
      .frame_rsp_next_page(frame_rd.rsp_next_page),
      .cpl_valid          (cpl_out.valid),
      .cpl_ready          (cpl_out.ready),
      .cpl                (cpl_out.cpl),
      .hit_valid          (hit_out.valid),
      .hit_ready          (hit_out.ready),
      .hit_data           (hit_out.data),
      .hit_last           (hit_out.last),
      .event_valid        (event_out.valid),
      .event_ready        (event_out.ready),
      .event_rec          (event_out.event_rec),
      .load_valid         (load_in.valid),
      .load               (load_in.load),
      .hold_req_valid     (seg_hold.req_valid),
      .hold_req_ready     (seg_hold.req_ready),
      .hold_req           (seg_hold.req),
      .hold_rsp_valid     (seg_hold.rsp_valid),
      .hold_rsp           (seg_hold.rsp),
      .flow_req_valid     (seg_flow.req_valid),
      .flow_req_ready     (seg_flow.req_ready),
      .flow_req           (seg_flow.req),
      .flow_rsp_valid     (seg_flow.rsp_valid),
      .flow_rsp           (seg_flow.rsp),
      .seg_dlv_valid      (seg_dlv.valid),
      .seg_dlv            (seg_dlv.dlv),
      .seg_credit         (seg_dlv.credit),
      .seg_credit_cell    (seg_dlv.credit_cell),
      .ret_req_valid      (ret_req.req_valid),
      .ret_req_ready      (ret_req.req_ready),
      .ret_req            (ret_req.req),
      .ret_rsp_valid      (ret_req.rsp_valid),
      .ret_rsp            (ret_req.rsp),
      .idle               (idle),
      .stat_out_of_window (stat_out_of_window),
      .stat_retransmit    (stat_retransmit),
      .stat_untracked     (stat_untracked),
      .stat_held_drop     (stat_held_drop),
      .stat_hits          (stat_hits),
      .stat_ack_ahead     (stat_ack_ahead),
      .stat_stripped      (stat_stripped),
      .stat_slide         (stat_slide),
      .stat_window_drop   (stat_window_drop),
      .stat_full_drop     (stat_full_drop),
      .stat_parked_drop   (stat_parked_drop),
      .stat_early_drop    (stat_early_drop),
      .stat_syn_data      (stat_syn_data),
      .stat_synack_drop   (stat_synack_drop)
  );

endmodule
