// =============================================================================
// hd_engine_chk.sv: engine handshake, queue and ownership assertions
// =============================================================================

module hd_engine_chk
  import hd_pkg::*;
#(
    localparam int COUNT_W = $clog2(TASKS_PER_CELL + 1)
) (
    input logic                clk,
    input logic                rst_n,
    input logic [ENGINE_W-1:0] engine_index,

    // Ports
    input logic                          cpl_valid,
    input logic                          cpl_ready,
    input hd_cpl_t                       cpl,
    input logic                          hit_valid,
    input logic                          hit_ready,
    input logic      [    HOST_DATA_W:0] hit_word,
    input logic                          event_valid,
    input logic                          event_ready,
    input hd_event_t                     event_rec,
    input logic                          desc_req_valid,
    input logic                          desc_req_ready,
    input logic      [     HANDLE_W-1:0] desc_req_handle,
    input logic                          frame_req_valid,
    input logic                          frame_req_ready,
    input logic      [PAGE_W+BEAT_W-1:0] frame_req,
    input logic                          snap_req_valid,
    input logic                          snap_req_ready,
    input logic      [     ENGINE_W-1:0] snap_req_engine,

    // Internals
    input logic                           task_push,
    input logic [CELL_W-1:0]              task_cell,
    input logic                           pop,
    input logic [CELL_W-1:0]              pop_cell,
    input logic [ CELLS-1:0][COUNT_W-1:0] queue_count,
    input logic [ LANES-1:0]              lane_idle,
    input logic [ LANES-1:0][ CELL_W-1:0] lane_cell,
    input logic [ CELLS-1:0]              loaded,
    input logic                           dlv_take,
    input logic                           dlv_reread,
    input logic [CELL_W-1:0]              dlv_cell,
    input logic [ LANES-1:0]              record_write,
    input logic [ LANES-1:0]              record_write_grant,
    input logic [ LANES-1:0]              walk_push,
    input logic [ LANES-1:0]              walk_ready,

    // Segment store
    input logic                         seg_hold_valid,
    input logic                         seg_hold_ready,
    input hd_hold_req_t                 seg_hold_req,
    input logic                         seg_flow_valid,
    input logic                         seg_flow_ready,
    input hd_seg_flow_req_t             seg_flow_req,
    input logic                         hold_rsp_q,
    input logic             [LANES-1:0] hold_rsp_valid,
    input logic                         flow_rsp_q,
    input logic             [LANES-1:0] flow_rsp_valid,
    input logic                         seg_dlv_q,
    input logic             [LANES-1:0] seg_dlv_push,
    input logic             [LANES-1:0] seg_dlv_room,

    // Retained store
    input logic                    ret_req_valid,
    input logic                    ret_req_ready,
    input hd_ret_req_t             ret_req,
    input logic                    ret_rsp_q,
    input logic        [LANES-1:0] ret_rsp_valid,
    input logic        [LANES-1:0] ret_waiting
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  a_cpl_hold :
  assert property (cpl_valid && !cpl_ready |=> cpl_valid && $stable(cpl));
  a_hit_hold :
  assert property (hit_valid && !hit_ready |=> hit_valid && $stable(hit_word));
  a_event_hold :
  assert property (event_valid && !event_ready |=> event_valid && $stable(event_rec));
  a_desc_hold :
  assert property (desc_req_valid && !desc_req_ready |=> desc_req_valid && $stable(
      desc_req_handle
  ));
  a_frame_hold :
  assert property (frame_req_valid && !frame_req_ready |=> frame_req_valid && $stable(frame_req));
  a_cpl_engine :
  assert property (cpl_valid |-> cpl.engine == engine_index);
  a_snap_engine :
  assert property (snap_req_valid |-> snap_req_engine == engine_index);

  // No ready while in reset
  a_snap_reset :
  assert property (@(posedge clk) !rst_n |-> !snap_req_ready);

  // ---------------------------------------------------------------------------
  // Task queue
  // ---------------------------------------------------------------------------

  a_queue_room :
  assert property (task_push |-> queue_count[task_cell] < COUNT_W'(TASKS_PER_CELL) ||
                   (pop && pop_cell == task_cell));
  a_queue_pop :
  assert property (pop |-> queue_count[pop_cell] != '0 && loaded[pop_cell]);

  // ---------------------------------------------------------------------------
  // Cell ownership
  // ---------------------------------------------------------------------------

  a_one_lane_per_cell :
  assert property (!lane_idle[0] && !lane_idle[1] |-> lane_cell[0] != lane_cell[1]);

  // A context arrives only into a cell no lane is working on
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_delivery_idle_cell :
    assert property (dlv_take && !dlv_reread |-> lane_idle[lane] || lane_cell[lane] != dlv_cell);
    a_write_grant :
    assert property (record_write_grant[lane] |-> record_write[lane]);
    a_walk_room :
    assert property (walk_push[lane] |-> walk_ready[lane]);
    a_seg_delivery_room :
    assert property (seg_dlv_push[lane] |-> seg_dlv_room[lane]);
  end

  // ---------------------------------------------------------------------------
  // Segment store
  // ---------------------------------------------------------------------------

  a_seg_hold_hold :
  assert property (seg_hold_valid && !seg_hold_ready |=> seg_hold_valid && $stable(seg_hold_req));
  a_seg_flow_hold :
  assert property (seg_flow_valid && !seg_flow_ready |=> seg_flow_valid && $stable(seg_flow_req));

  // Responses and deliveries name a cell that a lane is working on
  a_seg_hold_owner :
  assert property (hold_rsp_q |-> hold_rsp_valid != '0);
  a_seg_flow_owner :
  assert property (flow_rsp_q |-> flow_rsp_valid != '0);
  a_seg_delivery_owner :
  assert property (seg_dlv_q |-> seg_dlv_push != '0);

  // ---------------------------------------------------------------------------
  // Retained store
  // ---------------------------------------------------------------------------

  a_ret_req_hold :
  assert property (ret_req_valid && !ret_req_ready |=> ret_req_valid && $stable(ret_req));

  // Every answer finds its lane waiting for it
  a_ret_owner :
  assert property (ret_rsp_q |-> (ret_rsp_valid & ret_waiting) != '0);

endmodule

bind hd_engine hd_engine_chk u_engine_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .engine_index      (engine_index),
    .cpl_valid         (cpl_out.valid),
    .cpl_ready         (cpl_out.ready),
    .cpl               (cpl_out.cpl),
    .hit_valid         (hit_out.valid),
    .hit_ready         (hit_out.ready),
    .hit_word          ({hit_out.last, hit_out.data}),
    .event_valid       (event_out.valid),
    .event_ready       (event_out.ready),
    .event_rec         (event_out.event_rec),
    .desc_req_valid    (desc_rd.req_valid),
    .desc_req_ready    (desc_rd.req_ready),
    .desc_req_handle   (desc_rd.req_handle),
    .frame_req_valid   (frame_rd.req_valid),
    .frame_req_ready   (frame_rd.req_ready),
    .frame_req         ({frame_rd.req_page, frame_rd.req_beat}),
    .snap_req_valid    (snap.req_valid),
    .snap_req_ready    (snap.req_ready),
    .snap_req_engine   (snap.req_engine),
    .task_push         (task_push),
    .task_cell         (task_cell),
    .pop               (pop),
    .pop_cell          (pop_cell),
    .queue_count       (queue_count),
    .lane_idle         (lane_idle),
    .lane_cell         (lane_cell),
    .loaded            (loaded),
    .dlv_take          (dlv_take),
    .dlv_reread        (dlv_reread),
    .dlv_cell          (dlv_cell),
    .record_write      (record_write),
    .record_write_grant(record_write_grant),
    .walk_push         ({g_lane[1].u_scan.walk_push, g_lane[0].u_scan.walk_push}),
    .walk_ready        ({g_lane[1].u_scan.u_walk.in_ready, g_lane[0].u_scan.u_walk.in_ready}),
    .seg_hold_valid    (seg_hold.req_valid),
    .seg_hold_ready    (seg_hold.req_ready),
    .seg_hold_req      (seg_hold.req),
    .seg_flow_valid    (seg_flow.req_valid),
    .seg_flow_ready    (seg_flow.req_ready),
    .seg_flow_req      (seg_flow.req),
    .hold_rsp_q        (u_store.hold_rsp_q),
    .hold_rsp_valid    (u_store.hold_rsp_valid),
    .flow_rsp_q        (u_store.flow_rsp_q),
    .flow_rsp_valid    (u_store.flow_rsp_valid),
    .seg_dlv_q         (u_store.dlv_entry_valid),
    .seg_dlv_push      (u_store.dlv_push),
    .seg_dlv_room      (u_store.dlv_room),
    .ret_req_valid     (ret_req.req_valid),
    .ret_req_ready     (ret_req.req_ready),
    .ret_req           (ret_req.req),
    .ret_rsp_q         (ret_rsp_q),
    .ret_rsp_valid     (ret_rsp_valid),
    .ret_waiting       ({g_lane[1].u_lane.ret_waiting, g_lane[0].u_lane.ret_waiting})
);
