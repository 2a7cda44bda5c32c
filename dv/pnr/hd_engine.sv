// =============================================================================
// hd_engine.sv: routed engine netlist behind the RTL ports
// =============================================================================

// The routed netlist of hd_engine has its interfaces as flat ports, so a
// netlist run of the engine tests puts this module in the RTL's place and
// renames the netlist's module hd_engine_routed. The macro tells the
// testbench to leave out its probes into the engine's RTL.
`define HD_ROUTED_ENGINE

module hd_engine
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

  hd_engine_routed u_routed (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .engine_index           (engine_index),
      .cfg                    (cfg),
      .time_ns                (time_ns),
      .load_number            (load_number),
      .ret_tick               (ret_tick),
      .idle                   (idle),
      .stat_out_of_window     (stat_out_of_window),
      .stat_retransmit        (stat_retransmit),
      .stat_untracked         (stat_untracked),
      .stat_held_drop         (stat_held_drop),
      .stat_hits              (stat_hits),
      .stat_ack_ahead         (stat_ack_ahead),
      .stat_stripped          (stat_stripped),
      .stat_slide             (stat_slide),
      .stat_window_drop       (stat_window_drop),
      .stat_full_drop         (stat_full_drop),
      .stat_parked_drop       (stat_parked_drop),
      .stat_early_drop        (stat_early_drop),
      .stat_syn_data          (stat_syn_data),
      .stat_synack_drop       (stat_synack_drop),
      .\task_in.valid         (task_in.valid),
      .\task_in.task_entry    (task_in.task_entry),
      .\dlv_in.valid          (dlv_in.valid),
      .\dlv_in.dlv            (dlv_in.dlv),
      .\wb_done_in.valid      (wb_done_in.valid),
      .\wb_done_in.done       (wb_done_in.done),
      .\snap.req_valid        (snap.req_valid),
      .\snap.req_engine       (snap.req_engine),
      .\snap.req_cell         (snap.req_cell),
      .\snap.req_ready        (snap.req_ready),
      .\snap.rsp_valid        (snap.rsp_valid),
      .\snap.rsp              (snap.rsp),
      .\snap.job_valid        (snap.job_valid),
      .\snap.job_cell         (snap.job_cell),
      .\snap.job_end          (snap.job_end),
      .\desc_rd.req_valid     (desc_rd.req_valid),
      .\desc_rd.req_handle    (desc_rd.req_handle),
      .\desc_rd.req_ready     (desc_rd.req_ready),
      .\desc_rd.rsp_valid     (desc_rd.rsp_valid),
      .\desc_rd.rsp_handle    (desc_rd.rsp_handle),
      .\desc_rd.rsp_desc      (desc_rd.rsp_desc),
      .\frame_rd.req_valid    (frame_rd.req_valid),
      .\frame_rd.req_page     (frame_rd.req_page),
      .\frame_rd.req_beat     (frame_rd.req_beat),
      .\frame_rd.req_ready    (frame_rd.req_ready),
      .\frame_rd.rsp_valid    (frame_rd.rsp_valid),
      .\frame_rd.rsp_data     (frame_rd.rsp_data),
      .\frame_rd.rsp_next_page (frame_rd.rsp_next_page),
      .\cpl_out.valid         (cpl_out.valid),
      .\cpl_out.cpl           (cpl_out.cpl),
      .\cpl_out.ready         (cpl_out.ready),
      .\hit_out.valid         (hit_out.valid),
      .\hit_out.data          (hit_out.data),
      .\hit_out.last          (hit_out.last),
      .\hit_out.ready         (hit_out.ready),
      .\event_out.valid       (event_out.valid),
      .\event_out.event_rec   (event_out.event_rec),
      .\event_out.ready       (event_out.ready),
      .\load_in.valid         (load_in.valid),
      .\load_in.load          (load_in.load),
      .\seg_hold.req_valid    (seg_hold.req_valid),
      .\seg_hold.req          (seg_hold.req),
      .\seg_hold.req_ready    (seg_hold.req_ready),
      .\seg_hold.rsp_valid    (seg_hold.rsp_valid),
      .\seg_hold.rsp          (seg_hold.rsp),
      .\seg_flow.req_valid    (seg_flow.req_valid),
      .\seg_flow.req          (seg_flow.req),
      .\seg_flow.req_ready    (seg_flow.req_ready),
      .\seg_flow.rsp_valid    (seg_flow.rsp_valid),
      .\seg_flow.rsp          (seg_flow.rsp),
      .\seg_dlv.valid         (seg_dlv.valid),
      .\seg_dlv.dlv           (seg_dlv.dlv),
      .\seg_dlv.credit        (seg_dlv.credit),
      .\seg_dlv.credit_cell   (seg_dlv.credit_cell),
      .\ret_req.req_valid     (ret_req.req_valid),
      .\ret_req.req           (ret_req.req),
      .\ret_req.req_ready     (ret_req.req_ready),
      .\ret_req.rsp_valid     (ret_req.rsp_valid),
      .\ret_req.rsp           (ret_req.rsp)
  );

endmodule
