// =============================================================================
// hd_engine_tied.sv: engine with its index tied for synthesis
// =============================================================================

// In the block every engine gets its index as a constant, so a synthesis of
// the engine alone ties it here to see the same logic.
module hd_engine_tied
  import hd_pkg::*;
#(
    parameter int INDEX = ENGINES - 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input hd_cfg_t                  cfg,
    input logic    [    TIME_W-1:0] time_ns,
    input logic    [    LOAD_W-1:0] load_number,
    input logic    [RET_TICK_W-1:0] ret_tick,

    hd_task_if.dst    task_in,
    hd_ctx_dlv_if.dst dlv_in,
    hd_wb_done_if.dst wb_done_in,
    hd_snap_if.engine snap,

    hd_desc_rd_if.client  desc_rd,
    hd_frame_rd_if.client frame_rd,

    hd_cpl_if.src   cpl_out,
    hd_hit_if.src   hit_out,
    hd_event_if.src event_out,

    hd_load_if.dst load_in,

    hd_seg_hold_if.tcp seg_hold,
    hd_seg_flow_if.tcp seg_flow,
    hd_seg_dlv_if.lane seg_dlv,

    hd_ret_req_if.tcp ret_req,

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

  hd_engine u_engine (
      .clk               (clk),
      .rst_n             (rst_n),
      .engine_index      (ENGINE_W'(INDEX)),
      .cfg               (cfg),
      .time_ns           (time_ns),
      .load_number       (load_number),
      .ret_tick          (ret_tick),
      .task_in           (task_in),
      .dlv_in            (dlv_in),
      .wb_done_in        (wb_done_in),
      .snap              (snap),
      .desc_rd           (desc_rd),
      .frame_rd          (frame_rd),
      .cpl_out           (cpl_out),
      .hit_out           (hit_out),
      .event_out         (event_out),
      .load_in           (load_in),
      .seg_hold          (seg_hold),
      .seg_flow          (seg_flow),
      .seg_dlv           (seg_dlv),
      .ret_req           (ret_req),
      .idle              (idle),
      .stat_out_of_window(stat_out_of_window),
      .stat_retransmit   (stat_retransmit),
      .stat_untracked    (stat_untracked),
      .stat_held_drop    (stat_held_drop),
      .stat_hits         (stat_hits),
      .stat_ack_ahead    (stat_ack_ahead),
      .stat_stripped     (stat_stripped),
      .stat_slide        (stat_slide),
      .stat_window_drop  (stat_window_drop),
      .stat_full_drop    (stat_full_drop),
      .stat_parked_drop  (stat_parked_drop),
      .stat_early_drop   (stat_early_drop),
      .stat_syn_data     (stat_syn_data),
      .stat_synack_drop  (stat_synack_drop)
  );

endmodule
