// =============================================================================
// hd_engine_hard.sv: engine sub-block with flat ports
// =============================================================================

module hd_engine_hard
  import hd_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic [       ENGINE_W-1:0] engine_index,
    input logic [$bits(hd_cfg_t)-1:0] cfg,
    input logic [         TIME_W-1:0] time_ns,
    input logic [         LOAD_W-1:0] load_number,
    input logic [     RET_TICK_W-1:0] ret_tick,

    // Tasks and contexts
    input logic                           task_valid,
    input logic [   $bits(hd_task_t)-1:0] task_entry,
    input logic                           dlv_valid,
    input logic [$bits(hd_ctx_dlv_t)-1:0] dlv,
    input logic                           wb_done_valid,
    input logic [$bits(hd_wb_done_t)-1:0] wb_done,

    // Snapshots
    input  logic                            snap_req_valid,
    output logic                            snap_req_ready,
    input  logic [            ENGINE_W-1:0] snap_req_engine,
    input  logic [              CELL_W-1:0] snap_req_cell,
    output logic                            snap_rsp_valid,
    output logic [$bits(hd_snapshot_t)-1:0] snap_rsp,
    input  logic                            snap_job_valid,
    input  logic [              CELL_W-1:0] snap_job_cell,
    input  logic                            snap_job_end,

    // Frame store
    output logic                        desc_req_valid,
    input  logic                        desc_req_ready,
    output logic [        HANDLE_W-1:0] desc_req_handle,
    input  logic                        desc_rsp_valid,
    input  logic [        HANDLE_W-1:0] desc_rsp_handle,
    input  logic [$bits(hd_desc_t)-1:0] desc_rsp_desc,
    output logic                        frame_req_valid,
    input  logic                        frame_req_ready,
    output logic [          PAGE_W-1:0] frame_req_page,
    output logic [          BEAT_W-1:0] frame_req_beat,
    input  logic                        frame_rsp_valid,
    input  logic [          DATA_W-1:0] frame_rsp_data,
    input  logic [          PAGE_W-1:0] frame_rsp_next_page,

    // Results
    output logic                         cpl_valid,
    input  logic                         cpl_ready,
    output logic [  $bits(hd_cpl_t)-1:0] cpl,
    output logic                         hit_valid,
    input  logic                         hit_ready,
    output logic [      HOST_DATA_W-1:0] hit_data,
    output logic                         hit_last,
    output logic                         event_valid,
    input  logic                         event_ready,
    output logic [$bits(hd_event_t)-1:0] event_rec,

    // Automaton image
    input logic                        load_valid,
    input logic [$bits(hd_load_t)-1:0] load,

    // Segment store
    output logic                                hold_req_valid,
    input  logic                                hold_req_ready,
    output logic [    $bits(hd_hold_req_t)-1:0] hold_req,
    input  logic                                hold_rsp_valid,
    input  logic [    $bits(hd_hold_rsp_t)-1:0] hold_rsp,
    output logic                                flow_req_valid,
    input  logic                                flow_req_ready,
    output logic [$bits(hd_seg_flow_req_t)-1:0] flow_req,
    input  logic                                flow_rsp_valid,
    input  logic [$bits(hd_seg_flow_rsp_t)-1:0] flow_rsp,
    input  logic                                seg_dlv_valid,
    input  logic [         $bits(hd_dlv_t)-1:0] seg_dlv,
    output logic                                seg_credit,
    output logic [                  CELL_W-1:0] seg_credit_cell,

    // Retained store
    output logic                           ret_req_valid,
    input  logic                           ret_req_ready,
    output logic [$bits(hd_ret_req_t)-1:0] ret_req,
    input  logic                           ret_rsp_valid,
    input  logic [$bits(hd_ret_rsp_t)-1:0] ret_rsp,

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
  // The simulator compiles this module once for all the engines, and
  // synthesis can harden it on its own. Interfaces stay inside it, because
  // a separately compiled block takes no modports at its boundary.
  /*verilator hier_block*/

  // ---------------------------------------------------------------------------
  // Interfaces of the engine
  // ---------------------------------------------------------------------------

  hd_task_if task_bus ();
  hd_ctx_dlv_if dlv_bus ();
  hd_wb_done_if done_bus ();
  hd_snap_if snap_bus ();
  hd_desc_rd_if desc_bus ();
  hd_frame_rd_if frame_bus ();
  hd_cpl_if cpl_bus ();
  hd_hit_if hit_bus ();
  hd_event_if event_bus ();
  hd_load_if load_bus ();
  hd_seg_hold_if hold_bus ();
  hd_seg_flow_if flow_bus ();
  hd_seg_dlv_if seg_dlv_bus ();
  hd_ret_req_if ret_bus ();

  // Inputs
  assign task_bus.valid          = task_valid;
  assign task_bus.task_entry     = hd_task_t'(task_entry);
  assign dlv_bus.valid           = dlv_valid;
  assign dlv_bus.dlv             = hd_ctx_dlv_t'(dlv);
  assign done_bus.valid          = wb_done_valid;
  assign done_bus.done           = hd_wb_done_t'(wb_done);
  assign snap_bus.req_valid      = snap_req_valid;
  assign snap_bus.req_engine     = snap_req_engine;
  assign snap_bus.req_cell       = snap_req_cell;
  assign snap_bus.job_valid      = snap_job_valid;
  assign snap_bus.job_cell       = snap_job_cell;
  assign snap_bus.job_end        = snap_job_end;
  assign desc_bus.req_ready      = desc_req_ready;
  assign desc_bus.rsp_valid      = desc_rsp_valid;
  assign desc_bus.rsp_handle     = desc_rsp_handle;
  assign desc_bus.rsp_desc       = hd_desc_t'(desc_rsp_desc);
  assign frame_bus.req_ready     = frame_req_ready;
  assign frame_bus.rsp_valid     = frame_rsp_valid;
  assign frame_bus.rsp_data      = frame_rsp_data;
  assign frame_bus.rsp_next_page = frame_rsp_next_page;
  assign cpl_bus.ready           = cpl_ready;
  assign hit_bus.ready           = hit_ready;
  assign event_bus.ready         = event_ready;
  assign load_bus.valid          = load_valid;
  assign load_bus.load           = hd_load_t'(load);
  assign hold_bus.req_ready      = hold_req_ready;
  assign hold_bus.rsp_valid      = hold_rsp_valid;
  assign hold_bus.rsp            = hd_hold_rsp_t'(hold_rsp);
  assign flow_bus.req_ready      = flow_req_ready;
  assign flow_bus.rsp_valid      = flow_rsp_valid;
  assign flow_bus.rsp            = hd_seg_flow_rsp_t'(flow_rsp);
  assign seg_dlv_bus.valid       = seg_dlv_valid;
  assign seg_dlv_bus.dlv         = hd_dlv_t'(seg_dlv);
  assign ret_bus.req_ready       = ret_req_ready;
  assign ret_bus.rsp_valid       = ret_rsp_valid;
  assign ret_bus.rsp             = hd_ret_rsp_t'(ret_rsp);

  // Outputs
  assign snap_req_ready          = snap_bus.req_ready;
  assign snap_rsp_valid          = snap_bus.rsp_valid;
  assign snap_rsp                = snap_bus.rsp;
  assign desc_req_valid          = desc_bus.req_valid;
  assign desc_req_handle         = desc_bus.req_handle;
  assign frame_req_valid         = frame_bus.req_valid;
  assign frame_req_page          = frame_bus.req_page;
  assign frame_req_beat          = frame_bus.req_beat;
  assign cpl_valid               = cpl_bus.valid;
  assign cpl                     = cpl_bus.cpl;
  assign hit_valid               = hit_bus.valid;
  assign hit_data                = hit_bus.data;
  assign hit_last                = hit_bus.last;
  assign event_valid             = event_bus.valid;
  assign event_rec               = event_bus.event_rec;
  assign hold_req_valid          = hold_bus.req_valid;
  assign hold_req                = hold_bus.req;
  assign flow_req_valid          = flow_bus.req_valid;
  assign flow_req                = flow_bus.req;
  assign seg_credit              = seg_dlv_bus.credit;
  assign seg_credit_cell         = seg_dlv_bus.credit_cell;
  assign ret_req_valid           = ret_bus.req_valid;
  assign ret_req                 = ret_bus.req;

  // ---------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------

  hd_engine u_engine (
      .clk               (clk),
      .rst_n             (rst_n),
      .engine_index      (engine_index),
      .cfg               (hd_cfg_t'(cfg)),
      .time_ns           (time_ns),
      .ret_tick          (ret_tick),
      .task_in           (task_bus),
      .dlv_in            (dlv_bus),
      .wb_done_in        (done_bus),
      .snap              (snap_bus),
      .desc_rd           (desc_bus),
      .frame_rd          (frame_bus),
      .cpl_out           (cpl_bus),
      .hit_out           (hit_bus),
      .event_out         (event_bus),
      .load_in           (load_bus),
      .load_number       (load_number),
      .seg_hold          (hold_bus),
      .seg_flow          (flow_bus),
      .seg_dlv           (seg_dlv_bus),
      .ret_req           (ret_bus),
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
