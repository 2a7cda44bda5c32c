// =============================================================================
// hd_engine.sv: context cells, task queue, scheduler and two lanes
// =============================================================================

module hd_engine
  import hd_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic    [  ENGINE_W-1:0] engine_index,
    // The engine takes its policy fields and timeouts only
    /* verilator lint_off UNUSEDSIGNAL */
    input hd_cfg_t                  cfg,
    /* verilator lint_on UNUSEDSIGNAL */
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

  localparam int COUNT_W = $clog2(TASKS_PER_CELL + 1);
  localparam int POINTER_W = $clog2(TASKS_PER_CELL);
  localparam int RECORD_INDEX_W = CELL_W + 1;
  localparam int LIST_INDEX_W = $clog2(OUTPUT_LIST_ENTRIES);
  localparam int LIST_COUNT_W = $clog2(PATTERNS + 1);
  localparam int TRANS_W = STATE_W + 1;
  localparam int TRANS_ADDR_W = STATE_W + CLASS_W;
  localparam int INFO_W = LIST_INDEX_W + LIST_COUNT_W;
  localparam int HIT_COUNT_W = $clog2(HIT_BLOCK_MAX + 1);
  localparam int HIT_WORD_W = $clog2(HIT_BLOCK_MAX / (HOST_DATA_W / 32));

  // An expiry task is judged at its stamp, the time it entered the queue
  typedef struct packed {
    hd_task_kind_e          kind;
    logic [HANDLE_W-1:0]    handle;
    logic                   reread;
    logic [LAST_TIME_W-1:0] stamp;
  } queue_entry_t;

  // ---------------------------------------------------------------------------
  // Inputs for this engine
  // ---------------------------------------------------------------------------

  logic                      ready_q;
  logic         [TIME_W-1:0] now;
  logic                      task_push;
  logic         [CELL_W-1:0] task_cell;
  queue_entry_t              task_entry;
  logic                      dlv_take;
  logic         [CELL_W-1:0] dlv_cell;
  logic                      dlv_reread;
  logic                      dlv_stash_write;
  logic                      done_take;
  logic         [CELL_W-1:0] done_cell;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    now <= time_ns;
  end

  // The load number is registered at each engine because it fans out to all
  // of them. It arrives two cycles after the loader's busy falls, and a lane
  // compares it two cycles after dispatch at the earliest, so a task
  // dispatched once the load has ended still sees the new number.
  logic [LOAD_W-1:0] load_number_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_number_q <= '0;
    end else begin
      load_number_q <= load_number;
    end
  end

  assign task_push = task_in.valid && (task_in.task_entry.engine == engine_index);
  assign task_cell = task_in.task_entry.cell_index;
  assign task_entry = '{
          kind: task_in.task_entry.kind,
          handle: task_in.task_entry.handle,
          reread: task_in.task_entry.reread,
          stamp: line_stamp(now)
      };

  assign dlv_take = dlv_in.valid && (dlv_in.dlv.engine == engine_index);
  assign dlv_cell = dlv_in.dlv.cell_index;
  assign dlv_reread = dlv_in.dlv.source inside {CTX_REREAD_FOUND, CTX_REREAD_NONE};
  assign dlv_stash_write = dlv_take && (dlv_in.dlv.source == CTX_REREAD_FOUND);

  assign done_take = wb_done_in.valid && (wb_done_in.done.engine == engine_index);
  assign done_cell = wb_done_in.done.cell_index;

  // ---------------------------------------------------------------------------
  // Lane signals
  // ---------------------------------------------------------------------------

  logic             [ LANES-1:0]                     lane_idle;
  logic             [ LANES-1:0][        CELL_W-1:0] lane_cell;
  logic             [ LANES-1:0]                     disp_valid;
  logic             [ LANES-1:0]                     lane_stash_clear;
  logic             [ LANES-1:0]                     lane_slot_write;
  logic             [ LANES-1:0]                     lane_reuse;
  logic             [ LANES-1:0]                     lane_slot_write_valid;
  logic             [ LANES-1:0][        SLOT_W-1:0] lane_slot_write_slot;
  logic             [ LANES-1:0]                     cell_slot_valid_of;
  logic             [ LANES-1:0][        SLOT_W-1:0] cell_slot_of;
  logic             [ LANES-1:0]                     stash_found_of;
  logic             [ LANES-1:0]                     stash_slot_valid_of;
  logic             [ LANES-1:0][        SLOT_W-1:0] stash_slot_of;

  logic             [ LANES-1:0]                     record_read;
  logic             [ LANES-1:0][RECORD_INDEX_W-1:0] record_read_index;
  logic             [ LANES-1:0]                     record_read_grant;
  logic             [ LANES-1:0]                     record_read_valid;
  logic             [ LANES-1:0]                     record_write;
  hd_record_t       [ LANES-1:0]                     record_write_data;
  logic             [ LANES-1:0]                     record_write_grant;

  logic             [ LANES-1:0]                     desc_req_valid;
  logic             [ LANES-1:0]                     desc_req_ready;
  logic             [ LANES-1:0][      HANDLE_W-1:0] desc_req_handle;
  logic             [ LANES-1:0]                     desc_rsp_valid;

  logic             [ LANES-1:0]                     tcp_request;
  logic             [ LANES-1:0]                     tcp_grant;
  logic             [ LANES-1:0]                     tcp_readback;
  logic             [ LANES-1:0]                     tcp_skip;
  logic             [ LANES-1:0]                     tcp_done;
  hd_state_line_t   [ LANES-1:0]                     tcp_line;
  logic             [ LANES-1:0]                     tcp_is_tcp;
  logic             [ LANES-1:0]                     tcp_dir;
  logic             [ LANES-1:0]                     tcp_initiator;
  hd_tcp_hdr_t      [ LANES-1:0]                     tcp_header;
  logic             [ LANES-1:0][         LEN_W-1:0] tcp_payload_len;
  logic             [ LANES-1:0][         SEQ_W-1:0] tcp_data_seq;
  logic             [ LANES-1:0][         SEQ_W-1:0] tcp_data_end;
  logic             [ LANES-1:0][        TIME_W-1:0] tcp_timestamp;

  logic             [ LANES-1:0]                     scan_start;
  logic             [ LANES-1:0][        PAGE_W-1:0] scan_page;
  logic             [ LANES-1:0][         LEN_W-1:0] scan_byte;
  logic             [ LANES-1:0][         LEN_W-1:0] scan_length;
  logic             [ LANES-1:0][       STATE_W-1:0] scan_state;
  logic             [ LANES-1:0]                     scan_done;
  logic             [ LANES-1:0][       STATE_W-1:0] scan_final_state;
  hd_verdict_e      [ LANES-1:0]                     scan_verdict;
  logic             [ LANES-1:0]                     scan_hit;

  logic             [ LANES-1:0][               7:0] header_dir;
  logic             [ LANES-1:0][              31:0] header_slot;
  logic             [ LANES-1:0][     FLOW_ID_W-1:0] header_flow_id;
  logic             [ LANES-1:0][              63:0] header_base_offset;
  logic             [ LANES-1:0][        TIME_W-1:0] header_timestamp;

  logic             [ LANES-1:0]                     event_valid;
  logic             [ LANES-1:0]                     event_ready;
  hd_event_t        [ LANES-1:0]                     event_rec;
  logic             [ LANES-1:0]                     cpl_valid;
  logic             [ LANES-1:0]                     cpl_ready;
  hd_cpl_t          [ LANES-1:0]                     cpl;
  logic             [ LANES-1:0]                     lane_out_of_window;
  logic             [ LANES-1:0]                     lane_retransmit;
  logic             [ LANES-1:0]                     lane_held_drop;
  logic             [ LANES-1:0]                     lane_ack_ahead;
  logic             [ LANES-1:0]                     lane_stripped;
  logic             [ LANES-1:0]                     lane_slide;
  logic             [ LANES-1:0]                     lane_window_drop;
  logic             [ LANES-1:0]                     lane_full_drop;

  logic             [ LANES-1:0]                     ret_valid;
  logic             [ LANES-1:0]                     ret_grant;
  hd_ret_req_t      [ LANES-1:0]                     ret_lane_req;
  logic             [ LANES-1:0]                     ret_rsp_valid;
  logic                                              ret_rsp_q;
  hd_ret_rsp_t                                       ret_rsp;

  logic             [ LANES-1:0]                     hold_valid;
  logic             [ LANES-1:0]                     hold_grant;
  hd_hold_req_t     [ LANES-1:0]                     hold_req;
  logic             [ LANES-1:0]                     hold_rsp_valid;
  hd_hold_rsp_t                                      hold_rsp;
  logic             [ LANES-1:0]                     flow_valid;
  logic             [ LANES-1:0]                     flow_grant;
  hd_seg_flow_req_t [ LANES-1:0]                     flow_req;
  logic             [ LANES-1:0]                     flow_rsp_valid;
  hd_seg_flow_rsp_t                                  flow_rsp;
  logic             [ LANES-1:0]                     seg_dlv_valid;
  hd_dlv_t          [ LANES-1:0]                     seg_dlv_head;
  logic             [ LANES-1:0]                     seg_dlv_pop;

  // ---------------------------------------------------------------------------
  // Task queue
  // ---------------------------------------------------------------------------

  logic             [ CELLS-1:0][       COUNT_W-1:0] queue_count;
  logic                                              pop;
  logic             [CELL_W-1:0]                     pop_cell;
  queue_entry_t                                      pop_entry;

  hd_engine_queue #(
      .ENTRY_W($bits(queue_entry_t))
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (task_push),
      .push_cell (task_cell),
      .push_entry(task_entry),
      .pop       (pop),
      .pop_cell  (pop_cell),
      .pop_entry (pop_entry),
      .count     (queue_count)
  );

  // ---------------------------------------------------------------------------
  // Cell state
  // ---------------------------------------------------------------------------

  logic [ CELLS-1:0]                loaded;
  logic [ CELLS-1:0]                slot_valid;
  logic [ CELLS-1:0][   SLOT_W-1:0] slot;
  logic [ CELLS-1:0]                created_stale;
  logic [ CELLS-1:0]                stash_valid;
  logic [ CELLS-1:0]                stash_found;
  logic [ CELLS-1:0]                stash_slot_valid;
  logic [ CELLS-1:0][   SLOT_W-1:0] stash_slot;
  logic [ CELLS-1:0]                reread_queued;
  logic [ CELLS-1:0][POINTER_W-1:0] reread_ahead;
  logic [ CELLS-1:0]                busy;
  logic                             snap_take;
  logic [CELL_W-1:0]                snap_cell;
  logic                             snap_ended;
  logic [CELL_W-1:0]                snap_ended_cell;
  logic [ CELLS-1:0]                ended;
  logic [ LANES-1:0]                lane_hold;
  logic [ LANES-1:0]                lane_fresh;
  logic [ LANES-1:0]                cell_ended_of;

  hd_engine_cells u_cells (
      .clk                  (clk),
      .rst_n                (rst_n),
      .task_push            (task_push),
      .task_cell            (task_cell),
      .task_reread          (task_entry.reread),
      .task_alloc           (task_in.task_entry.alloc),
      .pop                  (pop),
      .pop_cell             (pop_cell),
      .queue_count          (queue_count),
      .dlv_take             (dlv_take),
      .dlv_cell             (dlv_cell),
      .dlv_reread           (dlv_reread),
      .dlv_found            (dlv_in.dlv.source == CTX_REREAD_FOUND),
      .dlv_slot_valid       (dlv_in.dlv.slot_valid),
      .dlv_slot             (dlv_in.dlv.slot),
      .done_take            (done_take),
      .done_cell            (done_cell),
      .done_slot_valid      (wb_done_in.done.slot_valid),
      .done_slot            (wb_done_in.done.slot),
      .snap_take            (snap_take),
      .snap_cell            (snap_cell),
      .snap_ended           (snap_ended),
      .snap_ended_cell      (snap_ended_cell),
      .lane_cell            (lane_cell),
      .lane_stash_clear     (lane_stash_clear),
      .lane_slot_write      (lane_slot_write),
      .lane_slot_write_valid(lane_slot_write_valid),
      .lane_slot_write_slot (lane_slot_write_slot),
      .lane_fresh           (lane_fresh),
      .lane_reuse           (lane_reuse),
      .loaded               (loaded),
      .ended                (ended),
      .slot_valid           (slot_valid),
      .slot                 (slot),
      .created_stale        (created_stale),
      .stash_valid          (stash_valid),
      .stash_found          (stash_found),
      .stash_slot_valid     (stash_slot_valid),
      .stash_slot           (stash_slot),
      .reread_queued        (reread_queued),
      .reread_ahead         (reread_ahead)
  );

  // ---------------------------------------------------------------------------
  // Scheduler
  // ---------------------------------------------------------------------------

  logic [ CELLS-1:0] eligible;
  logic [CELL_W-1:0] cell_choice;
  logic              cell_found;
  logic              dispatch_pending;
  logic              dispatch_lane;
  logic [CELL_W-1:0] dispatch_cell;
  logic              dispatch_job;
  logic              dispatch_end;
  logic [ LANES-1:0] lane_free;
  logic              free_lane;

  // Jobs of the binder's write-back, one per cell at most
  logic [ CELLS-1:0] job_due;
  logic [ CELLS-1:0] job_end;
  logic [ CELLS-1:0] job_eligible;
  logic [CELL_W-1:0] job_choice;
  logic              job_found;
  logic              job_pop;

  always_comb begin
    for (int index = 0; index < CELLS; index++) begin
      busy[index] = (dispatch_pending && dispatch_cell == CELL_W'(index));
      for (int lane = 0; lane < LANES; lane++) begin
        if (!lane_idle[lane] && lane_cell[lane] == CELL_W'(index)) begin
          busy[index] = 1'b1;
        end
      end
      eligible[index] = (queue_count[index] != '0) && loaded[index] && !busy[index] &&
          !(reread_queued[index] && reread_ahead[index] == '0 && !stash_valid[index]);
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_free
    assign lane_free[lane] = lane_idle[lane] && !(dispatch_pending && dispatch_lane == lane[0]);
  end
  assign free_lane = !lane_free[0];

  // The one-hot grant is not needed beside its index
  /* verilator lint_off PINCONNECTEMPTY */
  hd_arb_rr #(
      .N(CELLS)
  ) u_cell_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (eligible),
      .advance    (pop),
      .grant      (),
      .grant_index(cell_choice),
      .grant_valid(cell_found)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A job goes ahead of the queue. It runs on the context that the cell
  // still holds while its write-back waits, and frames that rejoined the
  // cell meanwhile may run before or after it.
  always_comb begin
    for (int index = 0; index < CELLS; index++) begin
      job_eligible[index] = job_due[index] && loaded[index] && !busy[index];
    end
  end

  hd_prio_enc #(
      .N(CELLS)
  ) u_job_pick (
      .request(job_eligible),
      .index  (job_choice),
      .found  (job_found)
  );

  assign job_pop = job_found && (lane_free != '0);
  assign pop = cell_found && (lane_free != '0) && !job_found;
  assign pop_cell = cell_choice;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_due <= '0;
    end else begin
      for (int index = 0; index < CELLS; index++) begin
        if (job_pop && job_choice == CELL_W'(index)) begin
          job_due[index] <= 1'b0;
        end
        if (snap.job_valid && snap.job_cell == CELL_W'(index)) begin
          job_due[index] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (snap.job_valid) begin
      job_end[snap.job_cell] <= snap.job_end;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dispatch_pending <= 1'b0;
    end else begin
      dispatch_pending <= pop || job_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop || job_pop) begin
      dispatch_lane <= free_lane;
      dispatch_cell <= job_pop ? job_choice : pop_cell;
      dispatch_job  <= job_pop;
      dispatch_end  <= job_end[job_choice];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_dispatch
    assign disp_valid[lane] = dispatch_pending && (dispatch_lane == lane[0]);
  end

  // A job is a control task of kind RELEASE whose tag says whether the flow
  // ends untracked
  hd_task_kind_e                   disp_kind;
  logic          [   HANDLE_W-1:0] disp_handle;
  logic                            disp_reread;
  logic          [LAST_TIME_W-1:0] disp_stamp;

  assign disp_kind   = dispatch_job ? TASK_RELEASE : pop_entry.kind;
  assign disp_handle = dispatch_job ? HANDLE_W'(dispatch_end) : pop_entry.handle;
  assign disp_reread = dispatch_job ? 1'b0 : pop_entry.reread;
  assign disp_stamp  = dispatch_job ? line_stamp(now) : pop_entry.stamp;

  assign idle = (queue_count == '0) && (lane_idle == '1) && !dispatch_pending && (job_due == '0);

  // ---------------------------------------------------------------------------
  // Cell records
  // ---------------------------------------------------------------------------

  hd_record_t record_read_data;

  hd_engine_records u_records (
      .clk               (clk),
      .rst_n             (rst_n),
      .ready             (ready_q),
      .dlv_take          (dlv_take),
      .dlv_reread_none   (dlv_in.dlv.source == CTX_REREAD_NONE),
      .dlv_stash_write   (dlv_stash_write),
      .dlv_cell          (dlv_cell),
      .dlv_record        (dlv_in.dlv.record),
      .lane_cell         (lane_cell),
      .record_read       (record_read),
      .record_read_index (record_read_index),
      .record_read_grant (record_read_grant),
      .record_read_valid (record_read_valid),
      .record_read_data  (record_read_data),
      .record_write      (record_write),
      .record_write_data (record_write_data),
      .record_write_grant(record_write_grant),
      .cell_slot_valid   (slot_valid),
      .cell_slot         (slot),
      .cell_created_stale(created_stale),
      .lane_hold         (lane_hold),
      .snap_take         (snap_take),
      .snap_cell         (snap_cell),
      .snap_ended        (snap_ended),
      .snap_ended_cell   (snap_ended_cell),
      .snap              (snap)
  );

  // ---------------------------------------------------------------------------
  // Frame store ports
  // ---------------------------------------------------------------------------

  logic [LANES-1:0]             frame_req_valid;
  logic [LANES-1:0]             frame_req_ready;
  logic [LANES-1:0][PAGE_W-1:0] frame_req_page;
  logic [LANES-1:0][BEAT_W-1:0] frame_req_beat;
  logic [LANES-1:0]             frame_rsp_valid;

  hd_engine_ports u_ports (
      .clk            (clk),
      .rst_n          (rst_n),
      .desc_req_valid (desc_req_valid),
      .desc_req_ready (desc_req_ready),
      .desc_req_handle(desc_req_handle),
      .desc_rsp_valid (desc_rsp_valid),
      .desc_rd        (desc_rd),
      .frame_req_valid(frame_req_valid),
      .frame_req_ready(frame_req_ready),
      .frame_req_page (frame_req_page),
      .frame_req_beat (frame_req_beat),
      .frame_rsp_valid(frame_rsp_valid),
      .frame_rd       (frame_rd)
  );

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  logic                       tcp_pick;
  logic                       tcp_last;
  logic                       tcp_out_valid;
  logic                       tcp_out_lane;
  hd_state_line_t             tcp_out_line;
  logic                       tcp_out_initiator;
  logic                       tcp_out_scan;
  logic           [LEN_W-1:0] tcp_out_scan_skip;
  logic           [LEN_W-1:0] tcp_out_scan_length;
  logic           [     63:0] tcp_out_base_offset;
  hd_verdict_e                tcp_out_floor;
  logic                       tcp_out_drop;
  logic                       tcp_out_window_drop;
  logic                       tcp_out_syn_data;
  logic                       tcp_out_synack_drop;
  logic                       tcp_out_early_drop;
  logic                       tcp_out_parked_drop;
  logic                       tcp_out_hold;
  logic                       tcp_out_in_order;
  logic                       tcp_out_retransmit;
  logic                       tcp_out_untracked;
  logic                       tcp_out_ack_ahead;
  logic                       tcp_out_strip;
  logic                       tcp_out_compare;
  logic           [LEN_W-1:0] tcp_out_compare_length;
  logic                       tcp_out_append;
  logic                       tcp_out_ack_move;
  logic                       tcp_out_empty;

  assign tcp_pick = (tcp_request[0] && tcp_request[1]) ? !tcp_last : tcp_request[1];
  assign tcp_grant[0] = tcp_request[0] && !tcp_pick;
  assign tcp_grant[1] = tcp_request[1] && tcp_pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tcp_last <= 1'b1;
    end else if (tcp_request != '0) begin
      tcp_last <= tcp_pick;
    end
  end

  hd_tcp u_tcp (
      .clk               (clk),
      .rst_n             (rst_n),
      .window_check      (cfg.window_check),
      .untracked_verdict (cfg.untracked_verdict),
      .syn_data_verdict  (cfg.syn_data_verdict),
      .in_valid          (tcp_request != '0),
      .in_lane           (tcp_pick),
      .in_readback       (tcp_readback[tcp_pick]),
      .in_skip           (tcp_skip[tcp_pick]),
      .in_line           (tcp_line[tcp_pick]),
      .in_is_tcp         (tcp_is_tcp[tcp_pick]),
      .in_dir            (tcp_dir[tcp_pick]),
      .in_initiator      (tcp_initiator[tcp_pick]),
      .in_tcp            (tcp_header[tcp_pick]),
      .in_payload_len    (tcp_payload_len[tcp_pick]),
      .in_data_seq       (tcp_data_seq[tcp_pick]),
      .in_data_end       (tcp_data_end[tcp_pick]),
      .in_timestamp      (tcp_timestamp[tcp_pick]),
      .out_valid         (tcp_out_valid),
      .out_lane          (tcp_out_lane),
      .out_line          (tcp_out_line),
      .out_initiator     (tcp_out_initiator),
      .out_scan          (tcp_out_scan),
      .out_scan_skip     (tcp_out_scan_skip),
      .out_scan_length   (tcp_out_scan_length),
      .out_base_offset   (tcp_out_base_offset),
      .out_floor         (tcp_out_floor),
      .out_drop          (tcp_out_drop),
      .out_window_drop   (tcp_out_window_drop),
      .out_syn_data      (tcp_out_syn_data),
      .out_synack_drop   (tcp_out_synack_drop),
      .out_early_drop    (tcp_out_early_drop),
      .out_parked_drop   (tcp_out_parked_drop),
      .out_hold          (tcp_out_hold),
      .out_in_order      (tcp_out_in_order),
      .out_retransmit    (tcp_out_retransmit),
      .out_untracked     (tcp_out_untracked),
      .out_ack_ahead     (tcp_out_ack_ahead),
      .out_strip         (tcp_out_strip),
      .out_compare       (tcp_out_compare),
      .out_compare_length(tcp_out_compare_length),
      .out_append        (tcp_out_append),
      .out_ack_move      (tcp_out_ack_move),
      .out_empty         (tcp_out_empty)
  );

  assign tcp_done[0] = tcp_out_valid && !tcp_out_lane;
  assign tcp_done[1] = tcp_out_valid && tcp_out_lane;

  // ---------------------------------------------------------------------------
  // Automaton
  // ---------------------------------------------------------------------------

  logic                                      automaton_loaded;
  logic        [LANES-1:0]                   class_read;
  logic        [LANES-1:0][             7:0] class_byte;
  logic        [LANES-1:0][     CLASS_W-1:0] class_data;
  logic        [LANES-1:0]                   trans_read;
  logic        [LANES-1:0][TRANS_ADDR_W-1:0] trans_address;
  logic        [LANES-1:0][     TRANS_W-1:0] trans_data;
  logic        [LANES-1:0]                   info_read;
  logic        [LANES-1:0][     STATE_W-1:0] info_state;
  logic        [LANES-1:0][      INFO_W-1:0] info_data;
  logic        [LANES-1:0]                   list_read;
  logic        [LANES-1:0][LIST_INDEX_W-1:0] list_index;
  logic        [LANES-1:0][   PATTERN_W-1:0] list_data;
  logic        [LANES-1:0]                   action_read;
  logic        [LANES-1:0][   PATTERN_W-1:0] action_pattern;
  hd_verdict_e [LANES-1:0]                   action_data;

  hd_scan_automaton u_automaton (
      .clk           (clk),
      .rst_n         (rst_n),
      .load_valid    (load_in.valid),
      .load          (load_in.load),
      .loaded        (automaton_loaded),
      .class_read    (class_read),
      .class_byte    (class_byte),
      .class_data    (class_data),
      .trans_read    (trans_read),
      .trans_address (trans_address),
      .trans_data    (trans_data),
      .info_read     (info_read),
      .info_state    (info_state),
      .info_data     (info_data),
      .list_read     (list_read),
      .list_index    (list_index),
      .list_data     (list_data),
      .action_read   (action_read),
      .action_pattern(action_pattern),
      .action_data   (action_data)
  );

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------

  logic [     LANES-1:0]                  flush_valid;
  logic [     LANES-1:0][HIT_COUNT_W-1:0] flush_count;
  logic [     LANES-1:0]                  flush_continuation;
  logic [     LANES-1:0]                  flush_done;
  logic [HIT_WORD_W-1:0]                  flush_word;
  logic [     LANES-1:0][HOST_DATA_W-1:0] flush_data;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign cell_slot_valid_of[lane] = slot_valid[lane_cell[lane]];
    assign cell_ended_of[lane] = ended[lane_cell[lane]];
    assign cell_slot_of[lane] = slot[lane_cell[lane]];
    assign stash_found_of[lane] = stash_found[lane_cell[lane]];
    assign stash_slot_valid_of[lane] = stash_slot_valid[lane_cell[lane]];
    assign stash_slot_of[lane] = stash_slot[lane_cell[lane]];

    hd_engine_lane u_lane (
        .clk                (clk),
        .rst_n              (rst_n),
        .engine_index       (engine_index),
        .timeout_established(cfg.timeout_established),
        .timeout_closing    (cfg.timeout_closing),
        .timeout_closed     (cfg.timeout_closed),
        .timeout_udp        (cfg.timeout_udp),
        .now                (now),
        .load_number        (load_number_q),
        .retain_window      (cfg.retain_window),
        .retain_age         (cfg.retain_age),
        .ret_tick           (ret_tick),
        .disp_valid         (disp_valid[lane]),
        .disp_cell          (dispatch_cell),
        .disp_kind          (disp_kind),
        .disp_handle        (disp_handle),
        .disp_reread        (disp_reread),
        .disp_stamp         (disp_stamp),
        .idle               (lane_idle[lane]),
        .cell_index         (lane_cell[lane]),
        .cell_slot_valid    (cell_slot_valid_of[lane]),
        .cell_slot          (cell_slot_of[lane]),
        .cell_ended         (cell_ended_of[lane]),
        .stash_found        (stash_found_of[lane]),
        .stash_slot_valid   (stash_slot_valid_of[lane]),
        .stash_slot         (stash_slot_of[lane]),
        .stash_clear        (lane_stash_clear[lane]),
        .slot_write         (lane_slot_write[lane]),
        .reuse              (lane_reuse[lane]),
        .slot_write_valid   (lane_slot_write_valid[lane]),
        .slot_write_slot    (lane_slot_write_slot[lane]),
        .record_read        (record_read[lane]),
        .record_read_index  (record_read_index[lane]),
        .record_read_grant  (record_read_grant[lane]),
        .record_read_valid  (record_read_valid[lane]),
        .record_read_data   (record_read_data),
        .record_write       (record_write[lane]),
        .record_write_data  (record_write_data[lane]),
        .record_write_grant (record_write_grant[lane]),
        .record_hold        (lane_hold[lane]),
        .fresh              (lane_fresh[lane]),
        .desc_req_valid     (desc_req_valid[lane]),
        .desc_req_ready     (desc_req_ready[lane]),
        .desc_req_handle    (desc_req_handle[lane]),
        .desc_rsp_valid     (desc_rsp_valid[lane]),
        .desc_rsp           (desc_rd.rsp_desc),
        .tcp_request        (tcp_request[lane]),
        .tcp_grant          (tcp_grant[lane]),
        .tcp_readback       (tcp_readback[lane]),
        .tcp_skip           (tcp_skip[lane]),
        .tcp_line           (tcp_line[lane]),
        .tcp_is_tcp         (tcp_is_tcp[lane]),
        .tcp_dir            (tcp_dir[lane]),
        .tcp_initiator      (tcp_initiator[lane]),
        .tcp_header         (tcp_header[lane]),
        .tcp_payload_len    (tcp_payload_len[lane]),
        .tcp_data_seq       (tcp_data_seq[lane]),
        .tcp_data_end       (tcp_data_end[lane]),
        .tcp_timestamp      (tcp_timestamp[lane]),
        .tcp_done           (tcp_done[lane]),
        .tcp_out_line       (tcp_out_line),
        .tcp_out_initiator  (tcp_out_initiator),
        .tcp_scan           (tcp_out_scan),
        .tcp_scan_skip      (tcp_out_scan_skip),
        .tcp_scan_length    (tcp_out_scan_length),
        .tcp_base_offset    (tcp_out_base_offset),
        .tcp_floor          (tcp_out_floor),
        .tcp_drop           (tcp_out_drop),
        .tcp_window_drop    (tcp_out_window_drop),
        .tcp_syn_data       (tcp_out_syn_data),
        .tcp_synack_drop    (tcp_out_synack_drop),
        .tcp_hold           (tcp_out_hold),
        .tcp_in_order       (tcp_out_in_order),
        .tcp_retransmit     (tcp_out_retransmit),
        .tcp_ack_ahead      (tcp_out_ack_ahead),
        .tcp_strip          (tcp_out_strip),
        .tcp_compare        (tcp_out_compare),
        .tcp_compare_length (tcp_out_compare_length),
        .tcp_append         (tcp_out_append),
        .tcp_ack_move       (tcp_out_ack_move),
        .tcp_empty          (tcp_out_empty),
        .ret_valid          (ret_valid[lane]),
        .ret_grant          (ret_grant[lane]),
        .ret_req            (ret_lane_req[lane]),
        .ret_rsp_valid      (ret_rsp_valid[lane]),
        .ret_rsp            (ret_rsp),
        .hold_valid         (hold_valid[lane]),
        .hold_grant         (hold_grant[lane]),
        .hold_req           (hold_req[lane]),
        .hold_rsp_valid     (hold_rsp_valid[lane]),
        .hold_rsp           (hold_rsp),
        .flow_valid         (flow_valid[lane]),
        .flow_grant         (flow_grant[lane]),
        .flow_req           (flow_req[lane]),
        .flow_rsp_valid     (flow_rsp_valid[lane]),
        .flow_rsp           (flow_rsp),
        .dlv_valid          (seg_dlv_valid[lane]),
        .dlv                (seg_dlv_head[lane]),
        .dlv_pop            (seg_dlv_pop[lane]),
        .scan_start         (scan_start[lane]),
        .scan_page          (scan_page[lane]),
        .scan_byte          (scan_byte[lane]),
        .scan_length        (scan_length[lane]),
        .scan_state         (scan_state[lane]),
        .scan_done          (scan_done[lane]),
        .scan_final_state   (scan_final_state[lane]),
        .scan_verdict       (scan_verdict[lane]),
        .header_dir         (header_dir[lane]),
        .header_slot        (header_slot[lane]),
        .header_flow_id     (header_flow_id[lane]),
        .header_base_offset (header_base_offset[lane]),
        .header_timestamp   (header_timestamp[lane]),
        .event_valid        (event_valid[lane]),
        .event_ready        (event_ready[lane]),
        .event_rec          (event_rec[lane]),
        .cpl_valid          (cpl_valid[lane]),
        .cpl_ready          (cpl_ready[lane]),
        .cpl                (cpl[lane]),
        .stat_out_of_window (lane_out_of_window[lane]),
        .stat_retransmit    (lane_retransmit[lane]),
        .stat_held_drop     (lane_held_drop[lane]),
        .stat_ack_ahead     (lane_ack_ahead[lane]),
        .stat_stripped      (lane_stripped[lane]),
        .stat_slide         (lane_slide[lane]),
        .stat_window_drop   (lane_window_drop[lane]),
        .stat_full_drop     (lane_full_drop[lane])
    );

    hd_scan u_scan (
        .clk                (clk),
        .rst_n              (rst_n),
        .start              (scan_start[lane]),
        .start_page         (scan_page[lane]),
        .start_byte         (scan_byte[lane]),
        .length             (scan_length[lane]),
        .start_state        (scan_state[lane]),
        .done               (scan_done[lane]),
        .final_state        (scan_final_state[lane]),
        .verdict            (scan_verdict[lane]),
        .hit_found          (scan_hit[lane]),
        .frame_req_valid    (frame_req_valid[lane]),
        .frame_req_ready    (frame_req_ready[lane]),
        .frame_req_page     (frame_req_page[lane]),
        .frame_req_beat     (frame_req_beat[lane]),
        .frame_rsp_valid    (frame_rsp_valid[lane]),
        .frame_rsp_data     (frame_rd.rsp_data),
        .frame_rsp_next_page(frame_rd.rsp_next_page),
        .flush_valid        (flush_valid[lane]),
        .flush_done         (flush_done[lane]),
        .flush_count        (flush_count[lane]),
        .flush_continuation (flush_continuation[lane]),
        .flush_word         (flush_word),
        .flush_data         (flush_data[lane]),
        .loaded             (automaton_loaded),
        .class_read         (class_read[lane]),
        .class_byte         (class_byte[lane]),
        .class_data         (class_data[lane]),
        .trans_read         (trans_read[lane]),
        .trans_address      (trans_address[lane]),
        .trans_data         (trans_data[lane]),
        .info_read          (info_read[lane]),
        .info_state         (info_state[lane]),
        .info_data          (info_data[lane]),
        .list_read          (list_read[lane]),
        .list_index         (list_index[lane]),
        .list_data          (list_data[lane]),
        .action_read        (action_read[lane]),
        .action_pattern     (action_pattern[lane]),
        .action_data        (action_data[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Hit blocks
  // ---------------------------------------------------------------------------

  hd_engine_hit u_hit (
      .clk               (clk),
      .rst_n             (rst_n),
      .engine_index      (engine_index),
      .flush_valid       (flush_valid),
      .flush_count       (flush_count),
      .flush_continuation(flush_continuation),
      .flush_done        (flush_done),
      .flush_word        (flush_word),
      .flush_data        (flush_data),
      .header_dir        (header_dir),
      .header_slot       (header_slot),
      .header_flow_id    (header_flow_id),
      .header_base_offset(header_base_offset),
      .header_timestamp  (header_timestamp),
      .hit               (hit_out)
  );

  // ---------------------------------------------------------------------------
  // Completions and events
  // ---------------------------------------------------------------------------

  // A choice is kept while its transfer is stalled, so the output holds
  logic cpl_hold;
  logic cpl_held;
  logic cpl_last;
  logic cpl_pick;
  logic event_hold;
  logic event_held;
  logic event_last;
  logic event_pick;

  assign cpl_pick = cpl_hold ? cpl_held : (cpl_valid[0] && cpl_valid[1]) ? !cpl_last : cpl_valid[1];
  assign cpl_out.valid = cpl_valid[cpl_pick];
  assign cpl_out.cpl = cpl[cpl_pick];
  assign cpl_ready[0] = cpl_out.ready && !cpl_pick;
  assign cpl_ready[1] = cpl_out.ready && cpl_pick;

  assign event_pick = event_hold ? event_held :
      (event_valid[0] && event_valid[1]) ? !event_last : event_valid[1];
  assign event_out.valid = event_valid[event_pick];
  assign event_out.event_rec = event_rec[event_pick];
  assign event_ready[0] = event_out.ready && !event_pick;
  assign event_ready[1] = event_out.ready && event_pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_hold   <= 1'b0;
      cpl_last   <= 1'b1;
      event_hold <= 1'b0;
      event_last <= 1'b1;
    end else begin
      cpl_hold   <= cpl_out.valid && !cpl_out.ready;
      event_hold <= event_out.valid && !event_out.ready;
      if (cpl_out.valid && cpl_out.ready) begin
        cpl_last <= cpl_pick;
      end
      if (event_out.valid && event_out.ready) begin
        event_last <= event_pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    cpl_held   <= cpl_pick;
    event_held <= event_pick;
  end

  // ---------------------------------------------------------------------------
  // Segment store
  // ---------------------------------------------------------------------------

  // A finished read-back frame is credited as its completion leaves
  hd_engine_store u_store (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_idle     (lane_idle),
      .lane_cell     (lane_cell),
      .hold_valid    (hold_valid),
      .hold_grant    (hold_grant),
      .hold_req      (hold_req),
      .hold_rsp_valid(hold_rsp_valid),
      .hold_rsp      (hold_rsp),
      .flow_valid    (flow_valid),
      .flow_grant    (flow_grant),
      .flow_req      (flow_req),
      .flow_rsp_valid(flow_rsp_valid),
      .flow_rsp      (flow_rsp),
      .dlv_valid     (seg_dlv_valid),
      .dlv           (seg_dlv_head),
      .dlv_pop       (seg_dlv_pop),
      .credit        (cpl_out.valid && cpl_out.ready && cpl_out.cpl.readback),
      .credit_cell   (cpl_out.cpl.cell_index),
      .seg_hold      (seg_hold),
      .seg_flow      (seg_flow),
      .seg_dlv       (seg_dlv)
  );

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  assign stat_out_of_window = lane_out_of_window != '0;
  assign stat_retransmit = lane_retransmit != '0;
  assign stat_untracked = tcp_out_valid && tcp_out_untracked;
  assign stat_held_drop = lane_held_drop != '0;
  assign stat_hits = 2'(scan_hit[0]) + 2'(scan_hit[1]);
  assign stat_ack_ahead = lane_ack_ahead != '0;
  assign stat_stripped = lane_stripped != '0;
  assign stat_slide = lane_slide != '0;
  assign stat_window_drop = lane_window_drop != '0;
  assign stat_full_drop = lane_full_drop != '0;
  assign stat_parked_drop = tcp_out_valid && tcp_out_parked_drop;
  assign stat_early_drop = tcp_out_valid && tcp_out_early_drop;
  assign stat_syn_data = tcp_out_valid && tcp_out_syn_data;
  assign stat_synack_drop = tcp_out_valid && tcp_out_synack_drop;

  // ---------------------------------------------------------------------------
  // Retained store
  // ---------------------------------------------------------------------------

  // A request is taken into the output register only while it is empty, so
  // the store's ready reaches no lane
  logic        ret_pick;
  logic        ret_last;
  logic        ret_out_valid;
  hd_ret_req_t ret_out;

  assign ret_pick = (ret_valid[0] && ret_valid[1]) ? !ret_last : ret_valid[1];
  assign ret_grant[0] = !ret_out_valid && ret_valid[0] && !ret_pick;
  assign ret_grant[1] = !ret_out_valid && ret_valid[1] && ret_pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_out_valid <= 1'b0;
      ret_last      <= 1'b1;
    end else if (!ret_out_valid) begin
      ret_out_valid <= ret_valid != '0;
      if (ret_valid != '0) begin
        ret_last <= ret_pick;
      end
    end else if (ret_req.req_ready) begin
      ret_out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!ret_out_valid) begin
      ret_out <= ret_lane_req[ret_pick];
    end
  end

  assign ret_req.req_valid = ret_out_valid;
  assign ret_req.req = ret_out;

  // Answers are registered before they are matched to a lane
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_rsp_q <= 1'b0;
    end else begin
      ret_rsp_q <= ret_req.rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ret_req.rsp_valid) begin
      ret_rsp <= ret_req.rsp;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_ret_rsp
    assign ret_rsp_valid[lane] = ret_rsp_q && !lane_idle[lane] &&
        ret_rsp.cell_index == lane_cell[lane];
  end


endmodule
