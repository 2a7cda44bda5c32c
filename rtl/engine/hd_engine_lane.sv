// =============================================================================
// hd_engine_lane.sv: task control of one lane
// =============================================================================

// A lane runs one task at a time. It holds a working copy of the cell's record
// and writes it back whole before the completion, so a snapshot sees either
// the record before the task or after it. A task that opens a read-back run
// keeps the lane, and with it the cell's reference, until the run's END.
module hd_engine_lane
  import hd_pkg::*;
#(
    localparam int RECORD_INDEX_W = CELL_W + 1,
    localparam int PAGE_INDEX_W   = SEQ_W - RET_PAGE_SHIFT
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [    ENGINE_W-1:0] engine_index,
    input logic [            31:0] timeout_established,
    input logic [            31:0] timeout_closing,
    input logic [            31:0] timeout_closed,
    input logic [            31:0] timeout_udp,
    input logic [      TIME_W-1:0] now,
    input logic [      LOAD_W-1:0] load_number,
    input logic [RET_WINDOW_W-1:0] retain_window,
    input logic [  RET_TICK_W-1:0] retain_age,
    input logic [  RET_TICK_W-1:0] ret_tick,

    // Dispatch
    input  logic                            disp_valid,
    input  logic          [     CELL_W-1:0] disp_cell,
    input  hd_task_kind_e                   disp_kind,
    input  logic          [   HANDLE_W-1:0] disp_handle,
    input  logic                            disp_reread,
    input  logic          [LAST_TIME_W-1:0] disp_stamp,
    output logic                            idle,
    output logic          [     CELL_W-1:0] cell_index,

    // Cell slot and reread result
    input  logic              cell_slot_valid,
    input  logic [SLOT_W-1:0] cell_slot,
    input  logic              cell_ended,
    input  logic              stash_found,
    input  logic              stash_slot_valid,
    input  logic [SLOT_W-1:0] stash_slot,
    output logic              stash_clear,
    output logic              slot_write,
    output logic              reuse,
    output logic              slot_write_valid,
    output logic [SLOT_W-1:0] slot_write_slot,

    // Record storage
    output logic                            record_read,
    output logic       [RECORD_INDEX_W-1:0] record_read_index,
    input  logic                            record_read_grant,
    input  logic                            record_read_valid,
    input  hd_record_t                      record_read_data,
    output logic                            record_write,
    output hd_record_t                      record_write_data,
    input  logic                            record_write_grant,
    output logic                            record_hold,
    output logic                            fresh,

    // Descriptor
    output logic                    desc_req_valid,
    input  logic                    desc_req_ready,
    output logic     [HANDLE_W-1:0] desc_req_handle,
    input  logic                    desc_rsp_valid,
    // The lane keeps only the segment fields; the key comes with the record
    /* verilator lint_off UNUSEDSIGNAL */
    input  hd_desc_t                desc_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Sequencer request
    output logic                        tcp_request,
    input  logic                        tcp_grant,
    output logic                        tcp_readback,
    output logic                        tcp_skip,
    output hd_state_line_t              tcp_line,
    output logic                        tcp_is_tcp,
    output logic                        tcp_dir,
    output logic                        tcp_initiator,
    output hd_tcp_hdr_t                 tcp_header,
    output logic           [ LEN_W-1:0] tcp_payload_len,
    output logic           [ SEQ_W-1:0] tcp_data_seq,
    output logic           [ SEQ_W-1:0] tcp_data_end,
    output logic           [TIME_W-1:0] tcp_timestamp,

    // Sequencer result
    input logic                       tcp_done,
    input hd_state_line_t             tcp_out_line,
    input logic                       tcp_out_initiator,
    input logic                       tcp_scan,
    input logic           [LEN_W-1:0] tcp_scan_skip,
    input logic           [LEN_W-1:0] tcp_scan_length,
    input logic           [     63:0] tcp_base_offset,
    input hd_verdict_e                tcp_floor,
    input logic                       tcp_drop,
    input logic                       tcp_window_drop,
    input logic                       tcp_syn_data,
    input logic                       tcp_synack_drop,
    input logic                       tcp_hold,
    input logic                       tcp_in_order,
    input logic                       tcp_retransmit,
    input logic                       tcp_ack_ahead,
    input logic                       tcp_strip,
    input logic                       tcp_compare,
    input logic           [LEN_W-1:0] tcp_compare_length,
    input logic                       tcp_append,
    input logic                       tcp_ack_move,
    input logic                       tcp_empty,

    // Retained store; the answer was matched to the lane's cell upstream
    output logic        ret_valid,
    input  logic        ret_grant,
    output hd_ret_req_t ret_req,
    input  logic        ret_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hd_ret_rsp_t ret_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Segment store requests and responses; the cell was matched upstream
    output logic             hold_valid,
    input  logic             hold_grant,
    output hd_hold_req_t     hold_req,
    input  logic             hold_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hd_hold_rsp_t     hold_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             flow_valid,
    input  logic             flow_grant,
    output hd_seg_flow_req_t flow_req,
    input  logic             flow_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hd_seg_flow_rsp_t flow_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Deliveries for this lane's cell
    input  logic    dlv_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  hd_dlv_t dlv,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    dlv_pop,

    // Scanner
    output logic                      scan_start,
    output logic        [ PAGE_W-1:0] scan_page,
    output logic        [  LEN_W-1:0] scan_byte,
    output logic        [  LEN_W-1:0] scan_length,
    output logic        [STATE_W-1:0] scan_state,
    input  logic                      scan_done,
    input  logic        [STATE_W-1:0] scan_final_state,
    input  hd_verdict_e               scan_verdict,

    // Hit block header fields
    output logic [          7:0] header_dir,
    output logic [         31:0] header_slot,
    output logic [FLOW_ID_W-1:0] header_flow_id,
    output logic [         63:0] header_base_offset,
    output logic [   TIME_W-1:0] header_timestamp,

    // Event
    output logic      event_valid,
    input  logic      event_ready,
    output hd_event_t event_rec,

    // Completion
    output logic    cpl_valid,
    input  logic    cpl_ready,
    output hd_cpl_t cpl,

    // Counters
    output logic stat_out_of_window,
    output logic stat_retransmit,
    output logic stat_held_drop,
    output logic stat_ack_ahead,
    output logic stat_stripped,
    output logic stat_slide,
    output logic stat_window_drop,
    output logic stat_full_drop
);

  typedef enum logic [4:0] {
    LANE_IDLE,
    LANE_FETCH,
    LANE_RESOLVE,
    LANE_STASH,
    LANE_REUSE,
    LANE_REUSE_EVENT,
    LANE_TCP_REQUEST,
    LANE_TCP_WAIT,
    LANE_HOLD_REQUEST,
    LANE_HOLD_WAIT,
    LANE_FLOW_REQUEST,
    LANE_FLOW_WAIT,
    LANE_SCAN_START,
    LANE_SCAN_WAIT,
    LANE_VERDICT,
    LANE_DELIVER,
    LANE_READBACK_DESC,
    LANE_READBACK_DROP,
    LANE_READBACK_VERDICT,
    LANE_READBACK_COMPLETE,
    LANE_CLOSE_CHECK,
    LANE_CONTROL_ELAPSED,
    LANE_CONTROL_COMPARE,
    LANE_RET_NEXT,
    LANE_RET_SLIDE,
    LANE_SLIDE_POINT,
    LANE_RET_REQUEST,
    LANE_RET_WAIT,
    LANE_ACK_WAIT,
    LANE_COMMIT,
    LANE_WRITE,
    LANE_COMPLETE
  } lane_state_e;

  typedef enum logic [2:0] {
    OP_COMPARE,
    OP_APPEND,
    OP_SLIDE,
    OP_EMPTY,
    OP_ACK,
    OP_RELEASE,
    OP_UNDO
  } ret_step_e;

  lane_state_e                      state;

  // ---------------------------------------------------------------------------
  // Task registers
  // ---------------------------------------------------------------------------

  hd_task_kind_e                    kind;
  logic           [   HANDLE_W-1:0] handle;
  logic                             reread;
  logic           [LAST_TIME_W-1:0] task_stamp;
  logic                             packet;
  hd_record_t                       record;

  logic                             record_requested;
  logic                             record_have;
  logic                             desc_requested;
  logic                             desc_have;

  // Descriptor fields that the task uses
  logic                             desc_dir;
  logic                             desc_is_tcp;
  hd_tcp_hdr_t                      desc_tcp;
  logic           [            7:0] desc_payload_offset;
  logic           [      LEN_W-1:0] desc_payload_len;
  logic           [      LEN_W-1:0] desc_frame_len;
  logic           [     TIME_W-1:0] desc_timestamp;
  // First payload sequence number and end, summed as the descriptor is taken
  logic           [      SEQ_W-1:0] desc_data_seq;
  logic           [      SEQ_W-1:0] desc_data_end;

  // Sequencer result kept for the scan and the completion
  hd_state_line_t                   job_line;
  logic                             job_initiator;
  logic           [      LEN_W-1:0] job_skip;
  logic           [      LEN_W-1:0] job_length;
  hd_verdict_e                      job_floor;
  logic                             job_drop;
  logic                             job_held;
  logic                             flow_active;
  hd_verdict_e                      frame_verdict;

  // Segment store run
  hd_seg_op_e                       flow_op;
  logic                             run_pending;
  logic                             delivering;
  logic                             delivery_skip;
  logic                             released;
  logic           [   HANDLE_W-1:0] readback_handle;
  hd_verdict_e                      readback_verdict;

  // Retained copy of the task
  ret_step_e                        ret_step;
  logic                             need_compare;
  logic                             need_advance;
  logic                             need_empty;
  logic                             need_append;
  logic                             need_ack;
  logic                             need_undo;
  logic                             ack_pending;
  logic                             appended;
  logic           [      SEQ_W-1:0] job_data_seq;
  logic                             unretained;
  logic                             slid;
  logic                             job_strip;
  logic                             job_syn_data;
  logic           [      LEN_W-1:0] compare_length;
  logic           [      SEQ_W-1:0] slide_ack;
  logic                             release_dir;
  logic                             fin_delta;
  logic                             job_retransmit;
  hd_ret_done_t                     task_ret;

  // Key-line flag of a context in a handshake state: its initiator is
  // direction 1. It is cleared when the handshake completes, so no record
  // in HBM carries it.
  localparam int KEY_LINE_INITIATOR = 2;

  assign packet = kind == TASK_PACKET;
  assign idle   = state == LANE_IDLE;

  // ---------------------------------------------------------------------------
  // Frames after a teardown snapshot
  // ---------------------------------------------------------------------------

  // Closed by an expiry rather than by FIN or RST, as the sequencer tells it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic closed_by_expiry(hd_state_line_t line);
    return line.state == FLOW_CLOSED && !line.dir0.flags.rst_seen &&
        !line.dir1.flags.rst_seen && !(line.dir0.flags.fin_acked && line.dir1.flags.fin_acked);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A frame that finds its cell ended came after the expired context was
  // taken for the flow-end record, so it starts a new flow of its own. From
  // its record read to its write, a frame on an expired context holds off
  // the cell's snapshot, which would otherwise miss it.
  logic record_owned;
  logic record_fetched;

  always_ff @(posedge clk) begin
    if (!rst_n || state == LANE_IDLE) begin
      record_owned   <= 1'b0;
      record_fetched <= 1'b0;
    end else begin
      if (state == LANE_FETCH && record_read && record_read_grant) begin
        record_owned <= 1'b1;
      end else if (state == LANE_WRITE && record_write_grant) begin
        record_owned <= 1'b0;
      end
      if (state == LANE_FETCH && record_read_valid) begin
        record_fetched <= 1'b1;
      end
    end
  end

  logic record_expired;

  assign record_expired = closed_by_expiry(record.state_line);
  assign record_hold    = packet && record_owned && (!record_fetched || record_expired);

  hd_state_line_t fresh_line;

  always_comb begin
    fresh_line             = '0;
    fresh_line.state       = FLOW_NEW;
    fresh_line.load_number = load_number;
    if (!desc_is_tcp) begin
      fresh_line.dir0.isn = '1;
      fresh_line.dir1.isn = '1;
    end
  end

  // ---------------------------------------------------------------------------
  // Half-open resolution
  // ---------------------------------------------------------------------------

  // The half-open context wins a reread only when this packet completes its
  // handshake: it comes from the initiator, acknowledges the responder's ISN
  // and follows the initiator's
  logic             sender_isn_valid;
  logic             receiver_isn_valid;
  logic [SEQ_W-1:0] sender_isn;
  logic [SEQ_W-1:0] receiver_isn;
  logic             completes_handshake;

  assign sender_isn_valid = desc_dir ? record.state_line.dir1.flags.isn_valid :
      record.state_line.dir0.flags.isn_valid;
  assign receiver_isn_valid = desc_dir ? record.state_line.dir0.flags.isn_valid :
      record.state_line.dir1.flags.isn_valid;
  assign sender_isn = desc_dir ? record.state_line.dir1.isn : record.state_line.dir0.isn;
  assign receiver_isn = desc_dir ? record.state_line.dir0.isn : record.state_line.dir1.isn;
  assign completes_handshake = sender_isn_valid && receiver_isn_valid &&
      (desc_dir == record.key_line.flags[KEY_LINE_INITIATOR]) &&
      desc_tcp.flags[TCP_ACK] && !desc_tcp.flags[TCP_SYN] &&
      (desc_tcp.ack == receiver_isn + SEQ_W'(1)) && (desc_tcp.seq == sender_isn + SEQ_W'(1));

  // ---------------------------------------------------------------------------
  // Retained spans
  // ---------------------------------------------------------------------------

  // The record holds the line before the segment and job_line the line after
  // it. A span sent to the store ends at the last byte below the scan point,
  // so a FIN that took effect is left out of its scan point and distance.
  // Of the line before the segment, only a few fields are read here
  /* verilator lint_off UNUSEDSIGNAL */
  hd_dir_state_t                      sender_pre;
  hd_dir_state_t                      receiver_pre;
  /* verilator lint_on UNUSEDSIGNAL */
  hd_dir_state_t                      sender_work;
  hd_dir_state_t                      receiver_work;
  hd_dir_state_t                      sender_next;
  hd_dir_state_t                      receiver_next;
  logic          [    RET_DIST_W-1:0] sender_distance;
  hd_ret_span_t                       sender_span;
  hd_ret_span_t                       compare_span;
  hd_ret_span_t                       receiver_span;
  hd_ret_span_t                       release_span;
  // The page offset of the last byte is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [         SEQ_W-1:0] append_end;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [  PAGE_INDEX_W-1:0] append_page;
  logic          [  RET_WINDOW_W-1:0] window_pages;
  logic          [RET_PAGE_SHIFT-1:0] slide_offset;
  logic          [         SEQ_W-1:0] slide_point;
  logic          [         SEQ_W-1:0] slide_target;
  logic                               slide_borrow;
  logic          [  PAGE_INDEX_W-1:0] slide_page_diff;

  // Only the span fields of the direction are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hd_ret_span_t byte_span(hd_dir_state_t dir);
    hd_ret_span_t span;
    span.retainer = dir.retainer;
    span.scan_page = dir.scan_page;
    span.scan_point = dir.next_seq - SEQ_W'(dir.flags.fin_seen);
    span.ack_distance = (dir.flags.fin_seen && dir.ack_distance != '0) ?
        dir.ack_distance - 1'b1 : dir.ack_distance;
    span.fin = dir.flags.fin_seen;
    return span;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign sender_pre = desc_dir ? record.state_line.dir1 : record.state_line.dir0;
  assign receiver_pre = desc_dir ? record.state_line.dir0 : record.state_line.dir1;
  assign sender_work = desc_dir ? job_line.dir1 : job_line.dir0;
  assign receiver_work = desc_dir ? job_line.dir0 : job_line.dir1;

  // Appends, slides and empties use the span before the segment, whose FIN
  // has not taken effect
  assign sender_distance = sender_work.ack_distance - RET_DIST_W'(fin_delta);
  assign sender_span = '{
          retainer: sender_work.retainer,
          scan_page: sender_work.scan_page,
          scan_point: sender_pre.next_seq,
          ack_distance: sender_distance,
          fin: 1'b0
      };

  // An append voided by the segment store's conflict is taken back. One
  // that stayed in an existing scan page left nothing inside the old span,
  // so the old line stands. Otherwise the store gives back the pages it
  // added and answers the old span, or an empty one when it lost the old
  // scan page's entry.
  hd_ret_span_t                   undo_span;
  logic                           undo_needed;
  logic          [     SEQ_W-1:0] undo_point;
  logic          [     SEQ_W-1:0] ack_point;
  logic          [RET_DIST_W-1:0] ack_step;
  logic          [     SEQ_W-1:0] ack_target;
  // Only the receiver's FIN flag and distance are read
  /* verilator lint_off UNUSEDSIGNAL */
  hd_dir_state_t                  receiver_out;
  /* verilator lint_on UNUSEDSIGNAL */

  assign receiver_out = desc_dir ? tcp_out_line.dir0 : tcp_out_line.dir1;

  assign undo_needed = appended &&
      (sender_pre.retainer == '0 || sender_work.scan_page != sender_pre.scan_page);
  assign undo_span = '{
          retainer: sender_work.retainer,
          scan_page: sender_work.scan_page,
          scan_point: undo_point,
          ack_distance: sender_distance,
          fin: 1'b0
      };

  // The record's spans are registered to take their arithmetic off the
  // request mux. A request that uses one is built at least a cycle after the
  // record last changed.
  hd_ret_span_t [1:0] record_span;

  always_ff @(posedge clk) begin
    record_span[0] <= byte_span(record.state_line.dir0);
    record_span[1] <= byte_span(record.state_line.dir1);
  end

  assign compare_span  = record_span[desc_dir];
  assign receiver_span = record_span[!desc_dir];
  assign release_span  = record_span[release_dir];

  always_comb begin
    sender_next   = sender_work;
    receiver_next = receiver_work;
    case (ret_step)
      OP_APPEND: begin
        if (ret_rsp.outcome == RET_DONE) begin
          sender_next.retainer     = ret_rsp.retainer;
          sender_next.scan_page    = ret_rsp.scan_page;
          sender_next.ack_distance = ret_rsp.ack_distance + RET_DIST_W'(fin_delta);
          if (sender_distance == '0) begin
            sender_next.ack_tick = ret_tick;
          end
        end
      end
      OP_SLIDE: begin
        sender_next.retainer     = ret_rsp.retainer;
        sender_next.scan_page    = ret_rsp.scan_page;
        sender_next.ack_distance = ret_rsp.ack_distance + RET_DIST_W'(fin_delta);
        sender_next.ack_tick     = ret_tick;
      end
      OP_EMPTY: begin
        sender_next.retainer  = '0;
        sender_next.scan_page = '0;
      end
      default: ;
    endcase
  end

  // A slide moves the acknowledgement point up by whole pages, just far
  // enough that the frame's last byte falls inside RETAIN_WINDOW pages, and
  // never past the scan point. It takes two steps after the answer.
  assign append_end = slide_point + SEQ_W'(job_length) - 1'b1;
  assign window_pages = retain_window == '0 ? RET_WINDOW_W'(1) : retain_window;

  // The target is compared with the scan point by page, with the borrow of
  // the offsets taken a cycle ahead. The sign alone decides, because an
  // equal pair gives the same point either way.
  assign slide_page_diff = slide_target[SEQ_W-1:RET_PAGE_SHIFT] -
      slide_point[SEQ_W-1:RET_PAGE_SHIFT] - PAGE_INDEX_W'(slide_borrow);

  // ---------------------------------------------------------------------------
  // Expiry
  // ---------------------------------------------------------------------------

  // The idle time is taken in the 1,024 ns units of the stored last time,
  // which are also the units of the timeouts. It is taken in two halves:
  // both high-half differences, with and without the borrow, are registered
  // beside the low half, so the comparison cycle holds no subtraction.
  // It runs up to the task's stamp rather than to now, because the frames
  // looked up after the task wait behind it, so a task that waited for a
  // lane would otherwise find a live flow idle.
  localparam int ELAPSED_HALF_W = LAST_TIME_W / 2;

  logic [              31:0] timeout;
  logic [  ELAPSED_HALF_W:0] elapsed_low;
  logic [ELAPSED_HALF_W-1:0] elapsed_high_no_borrow;
  logic [ELAPSED_HALF_W-1:0] elapsed_high_borrow;
  logic [   LAST_TIME_W-1:0] elapsed;
  logic                      expired;

  assign elapsed = {
    elapsed_low[ELAPSED_HALF_W] ? elapsed_high_borrow : elapsed_high_no_borrow,
    elapsed_low[ELAPSED_HALF_W-1:0]
  };
  assign expired = elapsed >= LAST_TIME_W'(timeout);

  always_comb begin
    case (record.state_line.state)
      FLOW_ESTABLISHED:            timeout = timeout_established;
      FLOW_UDP:                    timeout = timeout_udp;
      FLOW_FIN_WAIT, FLOW_CLOSING: timeout = timeout_closing;
      default:                     timeout = timeout_closed;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  logic      [     31:0] slot_word;
  hd_event_t             alert_event;
  hd_event_t             reuse_event;
  hd_alert_e             alert_code;
  logic      [LEN_W-1:0] alert_length;

  assign slot_word = cell_slot_valid ? 32'(cell_slot) : 32'hFFFF_FFFF;

  always_comb begin
    case (state)
      LANE_STASH:         alert_code = ALERT_HALF_OPEN_LOST;
      LANE_HOLD_WAIT:     alert_code = ALERT_UNCHECKED;
      LANE_FLOW_WAIT:     alert_code = ALERT_CONFLICT;
      LANE_READBACK_DROP: alert_code = ALERT_CONFLICT;
      LANE_RET_WAIT:      alert_code = ret_rsp.outcome == RET_ERROR ? ALERT_GAP : ALERT_CONFLICT;
      LANE_TCP_WAIT:      alert_code = tcp_synack_drop ? ALERT_SYNACK_ACK : ALERT_SYN_DATA;
      default:            alert_code = ALERT_SYN_DATA;
    endcase
  end

  // A gap alert announces the compared range that went out unchecked. Every
  // other alert, a conflict with the retained copy included, gives the
  // segment's own payload length.
  assign alert_length = alert_code == ALERT_GAP ? compare_length : desc_payload_len;

  hd_engine_event u_event (
      .alert_code (alert_code),
      .key        (record.key_line.key),
      .flow_id    (record.key_line.flow_id),
      .slot_word  (slot_word),
      .dir        (desc_dir),
      .seq        (desc_tcp.seq),
      .length     (alert_length),
      .timestamp  (desc_timestamp),
      .old_record (record_read_data),
      .now        (now),
      .alert_event(alert_event),
      .reuse_event(reuse_event)
  );

  // The byte counts and last time of a reuse record take two cycles in
  // LANE_REUSE_EVENT. The old directions are registered off the record RAM.
  // The first cycle registers each stream offset before its FIN byte is taken
  // off, and how the stored last time compares with the record's time. The
  // second applies the FIN, forms the last time and loads the record. Both
  // steps together are dir_bytes and line_time, too long for one cycle.
  // Only the fields of the byte counts are read
  /* verilator lint_off UNUSEDSIGNAL */
  hd_dir_state_t [            1:0]                   reuse_dir;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [LAST_TIME_W-1:0]                   reuse_last;
  logic                                              reuse_staged;
  logic          [            1:0][WRAP_W+SEQ_W-1:0] reuse_offset;
  logic          [            1:0]                   reuse_counted;
  logic          [            1:0]                   reuse_fin;
  logic                                              reuse_time_same;
  logic                                              reuse_time_ahead;
  logic          [     TIME_W-1:0]                   reuse_time;
  logic          [            1:0][WRAP_W+SEQ_W-1:0] reuse_bytes;
  hd_end_body_t                                      reuse_body_done;

  always_ff @(posedge clk) begin
    if (state == LANE_REUSE && record_read_valid) begin
      reuse_dir[0] <= record_read_data.state_line.dir0;
      reuse_dir[1] <= record_read_data.state_line.dir1;
      reuse_last   <= record_read_data.state_line.last_time;
    end
  end

  // Offsets and last time
  always_ff @(posedge clk) begin
    if (state == LANE_REUSE_EVENT && !reuse_staged) begin
      for (int dir = 0; dir < 2; dir++) begin
        reuse_offset[dir]  <= {reuse_dir[dir].wrap, reuse_dir[dir].next_seq + ~reuse_dir[dir].isn};
        reuse_counted[dir] <= reuse_dir[dir].flags.isn_valid || reuse_dir[dir].isn == '1;
        reuse_fin[dir]     <= reuse_dir[dir].flags.fin_seen;
      end
      reuse_time_same  <= reuse_last == line_stamp(event_rec.hdr.time_ns);
      reuse_time_ahead <= reuse_last > line_stamp(event_rec.hdr.time_ns);
    end
  end

  // Byte counts and last time, as dir_bytes and line_time
  always_comb begin
    reuse_time = event_rec.hdr.time_ns;
    if (!reuse_time_same) begin
      reuse_time = {
        event_rec.hdr.time_ns[TIME_W-1:LAST_TIME_W+LAST_TIME_SHIFT] -
            (TIME_W - LAST_TIME_W - LAST_TIME_SHIFT)'(reuse_time_ahead),
        reuse_last,
        {LAST_TIME_SHIFT{1'b1}}
      };
    end
    for (int dir = 0; dir < 2; dir++) begin
      reuse_bytes[dir] = reuse_counted[dir] ?
          reuse_offset[dir] - (WRAP_W + SEQ_W)'(reuse_fin[dir]) : '0;
    end
    reuse_body_done            = hd_end_body_t'(event_rec.body);
    reuse_body_done.dir0.bytes = 64'(reuse_bytes[0]);
    reuse_body_done.dir1.bytes = 64'(reuse_bytes[1]);
    reuse_body_done.last_time  = reuse_time;
  end

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  logic tcp_result;
  logic fetch_complete;
  logic hold_result;
  logic flow_result;
  logic hold_refused;
  logic needs_release;
  logic ret_result;
  logic retain_frame;
  logic closing;
  logic [1:0] span_held;

  logic ret_waiting;

  assign ret_waiting = state == LANE_RET_WAIT || ack_pending;
  assign ret_result  = state == LANE_RET_WAIT && ret_rsp_valid;

  // An acknowledgement in flight is the only request the lane has open, so
  // the next answer is its own
  logic ack_sent;
  logic ack_result;

  assign ack_sent   = state == LANE_RET_REQUEST && ret_grant && ret_step == OP_ACK;
  assign ack_result = ack_pending && ret_rsp_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_pending <= 1'b0;
    end else if (ack_sent) begin
      ack_pending <= 1'b1;
    end else if (ack_result) begin
      ack_pending <= 1'b0;
    end
  end

  // A read-back frame is always delivered, so it may move the
  // acknowledgement point or go unretained
  assign retain_frame = delivering;

  // A flow that ends gives back its retained spans
  assign closing = (record.state_line.state inside {FLOW_CLOSED, FLOW_UNTRACKED}) ||
      record.state_line.flags.untracked;
  assign span_held[0] = closing && record.state_line.dir0.retainer != '0;
  assign span_held[1] = closing && record.state_line.dir1.retainer != '0;

  // Taken with the idle time, a cycle ahead of the control decision
  logic [1:0] span_age;
  logic [1:0] span_aged;

  assign span_age[0] = retain_age != '0 && record.state_line.dir0.retainer != '0 &&
      RET_TICK_W'(ret_tick - record.state_line.dir0.ack_tick) >= retain_age;
  assign span_age[1] = retain_age != '0 && record.state_line.dir1.retainer != '0 &&
      RET_TICK_W'(ret_tick - record.state_line.dir1.ack_tick) >= retain_age;

  assign tcp_result = (state == LANE_TCP_WAIT) && tcp_done;
  assign fetch_complete = record_have && (desc_have || !packet);
  assign fresh = state == LANE_FETCH && fetch_complete && packet && !reread && cell_ended &&
      record_expired;
  assign hold_result = (state == LANE_HOLD_WAIT) && hold_rsp_valid;
  assign flow_result = (state == LANE_FLOW_WAIT) && flow_rsp_valid;
  assign hold_refused = hold_rsp.status inside {HOLD_HOLES, HOLD_BYTES, HOLD_SHARE, HOLD_TABLE};

  // Tag bit 0 of a RELEASE task ends the flow
  logic release_job;
  logic end_job;

  assign release_job = kind == TASK_RELEASE && !handle[0] && record.state_line.holder_valid;
  assign end_job = kind == TASK_RELEASE && handle[0];

  // A flow that ends or loses its record while it holds segments returns them
  assign needs_release = !released && record.state_line.holder_valid &&
      ((record.state_line.state inside {FLOW_CLOSED, FLOW_UNTRACKED}) ||
       record.state_line.flags.untracked);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state            <= LANE_IDLE;
      record_requested <= 1'b0;
      record_have      <= 1'b0;
      desc_requested   <= 1'b0;
      desc_have        <= 1'b0;
      event_valid      <= 1'b0;
      run_pending      <= 1'b0;
      delivering       <= 1'b0;
      released         <= 1'b0;
      reuse_staged     <= 1'b0;
    end else begin
      if (event_valid && event_ready) begin
        event_valid <= 1'b0;
      end

      case (state)
        LANE_IDLE: begin
          if (disp_valid) begin
            state            <= LANE_FETCH;
            record_requested <= 1'b0;
            record_have      <= 1'b0;
            desc_requested   <= 1'b0;
            desc_have        <= 1'b0;
            run_pending      <= 1'b0;
            delivering       <= 1'b0;
            released         <= 1'b0;
          end
        end

        LANE_FETCH: begin
          if (record_read && record_read_grant) begin
            record_requested <= 1'b1;
          end
          if (record_read_valid) begin
            record_have <= 1'b1;
          end
          if (desc_req_valid && desc_req_ready) begin
            desc_requested <= 1'b1;
          end
          if (desc_rsp_valid) begin
            desc_have <= 1'b1;
          end
          if (fetch_complete) begin
            if (!packet) begin
              state <= LANE_CONTROL_ELAPSED;
            end else if (reread) begin
              state <= LANE_RESOLVE;
            end else begin
              state <= LANE_TCP_REQUEST;
            end
          end
        end

        LANE_RESOLVE: begin
          record_requested <= 1'b0;
          record_have      <= 1'b0;
          if (stash_found && !completes_handshake) begin
            state <= LANE_STASH;
          end else if (stash_found) begin
            state <= LANE_REUSE;
          end else begin
            state <= LANE_TCP_REQUEST;
          end
        end

        // The old record of a reused slot ends with a flow-end record
        LANE_REUSE: begin
          if (record_read && record_read_grant) begin
            record_requested <= 1'b1;
          end
          if (record_read_valid) begin
            state <= LANE_REUSE_EVENT;
          end
        end

        LANE_REUSE_EVENT: begin
          reuse_staged <= !reuse_staged;
          if (reuse_staged) begin
            event_valid <= 1'b1;
            state       <= LANE_TCP_REQUEST;
          end
        end

        LANE_STASH: begin
          if (record_read && record_read_grant) begin
            record_requested <= 1'b1;
          end
          if (record_read_valid) begin
            event_valid <= 1'b1;
            state       <= LANE_TCP_REQUEST;
          end
        end

        LANE_TCP_REQUEST: begin
          if (tcp_grant) begin
            state <= LANE_TCP_WAIT;
          end
        end

        LANE_TCP_WAIT: begin
          if (tcp_done) begin
            if (delivering) begin
              state <= LANE_RET_NEXT;
            end else begin
              event_valid <= tcp_syn_data || tcp_synack_drop;
              if (tcp_drop) begin
                state <= LANE_VERDICT;
              end else if (tcp_hold) begin
                state <= LANE_HOLD_REQUEST;
              end else begin
                state <= LANE_RET_NEXT;
              end
            end
          end
        end

        LANE_HOLD_REQUEST: begin
          if (hold_grant) begin
            state <= LANE_HOLD_WAIT;
          end
        end

        LANE_HOLD_WAIT: begin
          if (hold_rsp_valid) begin
            if (hold_rsp.status == HOLD_UNCHECKED) begin
              event_valid <= 1'b1;
            end
            state <= hold_rsp.status == HOLD_HELD ? LANE_RET_NEXT : LANE_VERDICT;
          end
        end

        LANE_FLOW_REQUEST: begin
          if (flow_grant) begin
            state <= LANE_FLOW_WAIT;
          end
        end

        // An advance scans its own segment before the run; an eviction or
        // release goes straight to the deliveries
        LANE_FLOW_WAIT: begin
          if (flow_rsp_valid) begin
            if (flow_op == SEGOP_ADVANCE) begin
              if (flow_rsp.status == SEGRSP_CONFLICT) begin
                event_valid <= 1'b1;
              end
              run_pending <= flow_rsp.status == SEGRSP_RUN;
              state <= (flow_rsp.status == SEGRSP_CONFLICT && !undo_needed) ? LANE_VERDICT :
                  LANE_RET_NEXT;
            end else if (flow_rsp.status == SEGRSP_RUN) begin
              delivering <= 1'b1;
              state      <= LANE_DELIVER;
            end else begin
              state <= LANE_CLOSE_CHECK;
            end
          end
        end

        LANE_SCAN_START: state <= LANE_SCAN_WAIT;

        LANE_SCAN_WAIT: begin
          if (scan_done) begin
            state <= delivering ? LANE_READBACK_VERDICT :
                ack_pending ? LANE_ACK_WAIT : LANE_VERDICT;
          end
        end

        LANE_ACK_WAIT: begin
          if (!ack_pending) begin
            state <= LANE_VERDICT;
          end
        end

        LANE_VERDICT: begin
          run_pending <= 1'b0;
          delivering  <= run_pending;
          state       <= run_pending ? LANE_DELIVER : LANE_CLOSE_CHECK;
        end

        // Deliveries in the order the store sent them, up to END
        LANE_DELIVER: begin
          if (dlv_valid && !event_valid) begin
            case (dlv.kind)
              DLV_FRAME: begin
                desc_requested <= 1'b0;
                state          <= dlv.drop ? LANE_READBACK_DROP : LANE_READBACK_DESC;
              end
              DLV_SKIP: state <= LANE_TCP_REQUEST;
              default: begin
                delivering <= 1'b0;
                state      <= LANE_CLOSE_CHECK;
              end
            endcase
          end
        end

        LANE_READBACK_DESC: begin
          if (desc_req_valid && desc_req_ready) begin
            desc_requested <= 1'b1;
          end
          if (desc_rsp_valid) begin
            state <= LANE_TCP_REQUEST;
          end
        end

        LANE_READBACK_DROP: begin
          event_valid <= 1'b1;
          state       <= LANE_READBACK_COMPLETE;
        end

        LANE_READBACK_VERDICT: state <= LANE_READBACK_COMPLETE;

        LANE_READBACK_COMPLETE: begin
          if (cpl_ready) begin
            state <= LANE_DELIVER;
          end
        end

        LANE_CLOSE_CHECK: begin
          if (needs_release) begin
            released <= 1'b1;
            flow_op  <= SEGOP_RELEASE;
            state    <= LANE_FLOW_REQUEST;
          end else if (span_held != '0) begin
            release_dir <= !span_held[0];
            ret_step    <= OP_RELEASE;
            state       <= LANE_RET_REQUEST;
          end else begin
            state <= LANE_WRITE;
          end
        end

        // Requests of the segment, one at a time: the comparison, the
        // append, the segment store's advance and the acknowledgement. The
        // append goes ahead of the advance, so a refused append drops the
        // segment before any held frame is read back.
        LANE_RET_NEXT: begin
          if (need_compare) begin
            ret_step <= OP_COMPARE;
            state    <= LANE_RET_REQUEST;
          end else if (need_empty) begin
            ret_step <= OP_EMPTY;
            state    <= LANE_RET_REQUEST;
          end else if (need_append) begin
            ret_step <= OP_APPEND;
            state    <= LANE_RET_REQUEST;
          end else if (need_advance) begin
            flow_op <= SEGOP_ADVANCE;
            state   <= LANE_FLOW_REQUEST;
          end else if (need_undo) begin
            ret_step <= OP_UNDO;
            state    <= LANE_RET_REQUEST;
          end else if (need_ack) begin
            ret_step <= OP_ACK;
            state    <= LANE_RET_REQUEST;
          end else begin
            state <= LANE_COMMIT;
          end
        end

        LANE_RET_SLIDE: state <= LANE_SLIDE_POINT;

        LANE_SLIDE_POINT: begin
          ret_step <= OP_SLIDE;
          state    <= LANE_RET_REQUEST;
        end

        // The acknowledgement can't drop the segment, so its answer is
        // awaited only before the verdict, and the scan runs meanwhile
        LANE_RET_REQUEST: begin
          if (ret_grant) begin
            state <= ret_step == OP_ACK ? LANE_RET_NEXT : LANE_RET_WAIT;
          end
        end

        LANE_RET_WAIT: begin
          if (ret_rsp_valid) begin
            state <= LANE_RET_NEXT;
            case (ret_step)
              OP_COMPARE: begin
                if (ret_rsp.outcome inside {RET_DIFFER, RET_ERROR}) begin
                  event_valid <= 1'b1;
                end
                if (ret_rsp.outcome != RET_EQUAL && ret_rsp.outcome != RET_ERROR) begin
                  state <= LANE_VERDICT;
                end
              end
              OP_APPEND: begin
                if (ret_rsp.outcome == RET_WINDOW && retain_frame && !slid) begin
                  state <= LANE_RET_SLIDE;
                end else if (ret_rsp.outcome != RET_DONE && !retain_frame) begin
                  state <= LANE_VERDICT;
                end
              end
              OP_RELEASE: state <= LANE_CLOSE_CHECK;
              OP_UNDO:    state <= LANE_VERDICT;
              default: ;
            endcase
          end
        end

        LANE_COMMIT: begin
          if (delivering) begin
            state <= delivery_skip ? LANE_DELIVER :
                (job_length != '0) ? LANE_SCAN_START : LANE_READBACK_VERDICT;
          end else begin
            state <= (job_length != '0) ? LANE_SCAN_START :
                ack_pending ? LANE_ACK_WAIT : LANE_VERDICT;
          end
        end

        LANE_CONTROL_ELAPSED: state <= LANE_CONTROL_COMPARE;

        // A release job of a refused insert gives up the held segments of a
        // flow that goes on. One that ends the flow marks it untracked, and
        // the close check then releases its segments and spans.
        LANE_CONTROL_COMPARE: begin
          if (kind == TASK_EVICT) begin
            flow_op <= SEGOP_EVICT;
            state   <= LANE_FLOW_REQUEST;
          end else if (release_job) begin
            released <= 1'b1;
            flow_op  <= SEGOP_RELEASE;
            state    <= LANE_FLOW_REQUEST;
          end else begin
            state <= LANE_CLOSE_CHECK;
          end
        end

        LANE_WRITE: begin
          if (record_write_grant) begin
            state <= LANE_COMPLETE;
          end
        end

        LANE_COMPLETE: begin
          if (cpl_ready) begin
            state <= LANE_IDLE;
          end
        end

        default: state <= LANE_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------

  logic deliver_take;
  logic desc_rsp_syn;

  assign deliver_take = (state == LANE_DELIVER) && dlv_valid && !event_valid;
  assign desc_rsp_syn = desc_rsp.is_tcp && desc_rsp.tcp.flags[TCP_SYN] && !delivering;

  // Payload end of a descriptor. The length is added to the low half
  // alone, whose carry then picks the high half of the sequence number or
  // its increment, because the descriptor arrives late in the cycle.
  localparam int END_LOW_W = 16;
  localparam int END_HIGH_W = SEQ_W - END_LOW_W;

  logic [END_LOW_W:0] desc_end_low;
  logic [END_HIGH_W-1:0] desc_seq_high_next;
  logic [SEQ_W-1:0] desc_end;

  assign desc_end_low = {1'b0, desc_rsp.tcp.seq[END_LOW_W-1:0]} + (END_LOW_W + 1)'(desc_rsp_syn) +
      (END_LOW_W + 1)'(desc_rsp.payload_len);
  assign desc_seq_high_next = desc_rsp.tcp.seq[SEQ_W-1:END_LOW_W] + 1'b1;
  assign desc_end = {
    desc_end_low[END_LOW_W] ? desc_seq_high_next : desc_rsp.tcp.seq[SEQ_W-1:END_LOW_W],
    desc_end_low[END_LOW_W-1:0]
  };

  always_ff @(posedge clk) begin
    if (state == LANE_IDLE && disp_valid) begin
      task_ret <= '0;
      cell_index <= disp_cell;
      kind <= disp_kind;
      handle <= disp_handle;
      reread <= disp_reread;
      task_stamp <= disp_stamp;
      job_held <= 1'b0;
    end

    if (desc_rsp_valid) begin
      desc_dir            <= desc_rsp.dir;
      desc_is_tcp         <= desc_rsp.is_tcp;
      desc_tcp            <= desc_rsp.tcp;
      desc_payload_offset <= desc_rsp.payload_offset;
      desc_payload_len    <= desc_rsp.payload_len;
      desc_frame_len      <= desc_rsp.frame_len;
      desc_timestamp      <= desc_rsp.timestamp;
      desc_data_seq       <= desc_rsp.tcp.seq + SEQ_W'(desc_rsp_syn);
      desc_data_end       <= desc_end;
    end

    // A skipped range goes to the sequencer as a segment at the range's end,
    // which its seq carries here. A dropped frame keeps its sequence number
    // and payload length for the conflict alert.
    if (deliver_take) begin
      delivery_skip    <= dlv.kind == DLV_SKIP;
      readback_handle  <= dlv.handle;
      desc_dir         <= dlv.dir;
      desc_is_tcp      <= 1'b1;
      desc_tcp         <= '0;
      desc_tcp.seq     <= dlv.seq;
      desc_payload_len <= (dlv.kind == DLV_SKIP) ? '0 : LEN_W'(dlv.length);
      desc_timestamp   <= now;
      // A read-back frame takes both from its descriptor next
      desc_data_seq    <= dlv.seq;
      desc_data_end    <= dlv.seq;
    end

    // A context saved under another automaton image restarts at the root
    if (record_read_valid && state != LANE_REUSE) begin
      record <= record_read_data;
      record.state_line.load_number <= load_number;
      if (record_read_data.state_line.load_number != load_number) begin
        record.state_line.dir0.astate <= '0;
        record.state_line.dir1.astate <= '0;
      end
      if (state == LANE_STASH) begin
        record.state_line.flags.reread_done <= 1'b1;
      end
    end

    if (state == LANE_RESOLVE) begin
      record.state_line.flags.reread_done <= 1'b1;
    end

    if (fresh) begin
      record.key_line.created                   <= desc_timestamp;
      record.key_line.flags[KEY_LINE_INITIATOR] <= 1'b0;
      record.state_line                         <= fresh_line;
    end

    // An event is loaded only while none is pending
    if (state == LANE_STASH && record_read_valid) begin
      event_rec <= alert_event;
    end else if (state == LANE_REUSE && record_read_valid) begin
      event_rec <= reuse_event;
    end else if (state == LANE_REUSE_EVENT && reuse_staged) begin
      event_rec.body <= reuse_body_done;
    end else if ((tcp_result && !delivering && (tcp_syn_data || tcp_synack_drop)) ||
                 (hold_result && hold_rsp.status == HOLD_UNCHECKED) ||
                 (flow_result && flow_op == SEGOP_ADVANCE && flow_rsp.status == SEGRSP_CONFLICT) ||
                 state == LANE_READBACK_DROP) begin
      event_rec <= alert_event;
    end

    // The sequencer's line waits in job_line for the answers of both stores
    // and is taken at the commit. A drop by either leaves the record as it
    // was, except for the holder that the segment store reported.
    if (tcp_result) begin
      job_line <= tcp_out_line;
      job_initiator <= tcp_out_initiator;
      job_skip <= tcp_scan_skip;
      job_length <= tcp_scan ? tcp_scan_length : '0;
      job_floor <= tcp_floor;
      job_drop <= tcp_drop;
      header_base_offset <= tcp_base_offset;
      job_strip <= tcp_strip && !delivering;
      job_syn_data <= tcp_syn_data && !delivering;
      need_compare <= tcp_compare && !delivering && !tcp_drop;
      need_advance <= tcp_in_order && !delivering && !tcp_drop && tcp_out_line.holder_valid;
      need_empty <= tcp_empty && sender_pre.retainer != '0;
      need_append <= tcp_append && !tcp_drop && tcp_scan_length != '0;
      need_ack <= tcp_ack_move && !delivering && !tcp_drop && receiver_pre.retainer != '0;
      need_undo <= 1'b0;
      appended <= 1'b0;
      job_data_seq <= desc_tcp.seq + SEQ_W'(desc_tcp.flags[TCP_SYN]);
      unretained <= tcp_empty;
      slid <= 1'b0;
      compare_length <= tcp_compare_length;
      job_retransmit <= tcp_retransmit && !delivering;
      fin_delta          <= desc_dir ? (tcp_out_line.dir1.flags.fin_seen && !sender_pre.flags.fin_seen) :
          (tcp_out_line.dir0.flags.fin_seen && !sender_pre.flags.fin_seen);
      ack_step <= (receiver_out.flags.fin_seen && receiver_out.ack_distance == '0) ?
          RET_DIST_W'(1) : receiver_out.ack_distance;
      if (tcp_ack_move && !delivering) begin
        if (desc_dir) begin
          job_line.dir0.ack_tick <= ret_tick;
        end else begin
          job_line.dir1.ack_tick <= ret_tick;
        end
      end
    end

    if (hold_result) begin
      if (hold_rsp.status == HOLD_HELD) begin
        job_line.holder_valid <= 1'b1;
        job_line.holder       <= hold_rsp.holder;
        job_held              <= 1'b1;
      end else begin
        job_drop <= 1'b1;
      end
    end

    if (flow_result) begin
      if (flow_op == SEGOP_ADVANCE) begin
        need_advance <= 1'b0;
        if (flow_rsp.status == SEGRSP_CONFLICT) begin
          job_drop  <= 1'b1;
          need_undo <= undo_needed;
        end else begin
          job_line.holder_valid <= flow_rsp.holding;
          if (!flow_rsp.holding) begin
            job_line.holder <= '0;
          end
        end
      end else if (flow_rsp.status != SEGRSP_RUN) begin
        // An eviction of another holder answers holding for a context that
        // may have none
        record.state_line.holder_valid <= record.state_line.holder_valid && flow_rsp.holding;
        if (!(record.state_line.holder_valid && flow_rsp.holding)) begin
          record.state_line.holder <= '0;
        end
      end
    end

    // Answers of the retained store
    if (ret_result) begin
      case (ret_step)
        OP_COMPARE: need_compare <= 1'b0;
        OP_APPEND: begin
          if (ret_rsp.outcome == RET_DONE) begin
            need_append <= 1'b0;
            appended    <= 1'b1;
          end else if (retain_frame && (slid || ret_rsp.outcome != RET_WINDOW)) begin
            need_append <= 1'b0;
            need_empty  <= sender_work.retainer != '0;
            unretained  <= 1'b1;
          end
        end
        OP_SLIDE: slid <= 1'b1;
        OP_EMPTY: need_empty <= 1'b0;
        OP_UNDO: need_undo <= 1'b0;
        default: ;
      endcase
      if (ret_step == OP_COMPARE && ret_rsp.outcome != RET_EQUAL) begin
        if (ret_rsp.outcome inside {RET_DIFFER, RET_ERROR}) begin
          event_rec <= alert_event;
        end
        if (ret_rsp.outcome != RET_ERROR) begin
          job_drop <= 1'b1;
        end
      end
      if (ret_step == OP_APPEND && ret_rsp.outcome != RET_DONE && !retain_frame) begin
        job_drop <= 1'b1;
      end
      if (ret_step == OP_UNDO) begin
        if (desc_dir) begin
          record.state_line.dir1.retainer     <= ret_rsp.retainer;
          record.state_line.dir1.scan_page    <= ret_rsp.scan_page;
          record.state_line.dir1.ack_distance <= ret_rsp.ack_distance;
        end else begin
          record.state_line.dir0.retainer     <= ret_rsp.retainer;
          record.state_line.dir0.scan_page    <= ret_rsp.scan_page;
          record.state_line.dir0.ack_distance <= ret_rsp.ack_distance;
        end
      end else if (ret_step == OP_RELEASE) begin
        if (release_dir) begin
          record.state_line.dir1.retainer     <= ret_rsp.retainer;
          record.state_line.dir1.scan_page    <= ret_rsp.scan_page;
          record.state_line.dir1.ack_distance <= ret_rsp.ack_distance;
        end else begin
          record.state_line.dir0.retainer     <= ret_rsp.retainer;
          record.state_line.dir0.scan_page    <= ret_rsp.scan_page;
          record.state_line.dir0.ack_distance <= ret_rsp.ack_distance;
        end
      end else begin
        job_line.dir0 <= desc_dir ? receiver_next : sender_next;
        job_line.dir1 <= desc_dir ? sender_next : receiver_next;
      end
    end

    if (state == LANE_COMMIT) begin
      record.state_line <= job_line;
      record.key_line.flags[KEY_LINE_INITIATOR] <= job_initiator;
      if (unretained) begin
        if (desc_dir) begin
          record.state_line.dir1.retainer     <= '0;
          record.state_line.dir1.scan_page    <= '0;
          record.state_line.dir1.ack_distance <= '0;
        end else begin
          record.state_line.dir0.retainer     <= '0;
          record.state_line.dir0.scan_page    <= '0;
          record.state_line.dir0.ack_distance <= '0;
        end
      end
    end

    if (ack_sent) begin
      need_ack <= 1'b0;
    end

    // The acknowledgement's answer can come before or after the commit
    if (ack_result) begin
      if (desc_dir) begin
        job_line.dir0.retainer           <= ret_rsp.retainer;
        job_line.dir0.scan_page          <= ret_rsp.scan_page;
        record.state_line.dir0.retainer  <= ret_rsp.retainer;
        record.state_line.dir0.scan_page <= ret_rsp.scan_page;
      end else begin
        job_line.dir1.retainer           <= ret_rsp.retainer;
        job_line.dir1.scan_page          <= ret_rsp.scan_page;
        record.state_line.dir1.retainer  <= ret_rsp.retainer;
        record.state_line.dir1.scan_page <= ret_rsp.scan_page;
      end
    end

    if (state == LANE_VERDICT && job_drop) begin
      record.state_line.holder_valid <= job_line.holder_valid;
      record.state_line.holder       <= job_line.holder;
    end

    // Free-running: the operands have been stable for several cycles when
    // an append's answer asks for a slide or a conflict for an undo. The
    // sums start from the registered scan point, a cycle behind the record,
    // to keep the direction select off their carry chains.
    slide_point <= sender_pre.next_seq;
    append_page <= append_end[SEQ_W-1:RET_PAGE_SHIFT];
    slide_offset <= RET_PAGE_SHIFT'(sender_pre.next_seq - SEQ_W'(sender_distance));
    slide_borrow <= slide_offset < slide_point[RET_PAGE_SHIFT-1:0];
    undo_point <= slide_point + SEQ_W'(job_length);

    // The acknowledgement can be asked for in the cycle after the
    // sequencer's answer. Its step is therefore taken from that answer as it
    // arrives, and its point from the record, which holds since the fetch.
    ack_point <= receiver_pre.next_seq;
    ack_target <= ack_point - SEQ_W'(ack_step);

    // The slide keeps the old point's offset in its page, so only the page
    // number is summed
    if (state == LANE_RET_SLIDE) begin
      slide_target <= {
        PAGE_INDEX_W'(append_page + 1'b1 - PAGE_INDEX_W'(window_pages)), slide_offset
      };
    end

    if (state == LANE_SLIDE_POINT) begin
      slide_ack <= slide_page_diff[PAGE_INDEX_W-1] ? slide_target : slide_point;
    end

    if (state == LANE_SCAN_WAIT && scan_done) begin
      record.state_line.verdict <= verdict_max(record.state_line.verdict, scan_verdict);
      if (desc_dir) begin
        record.state_line.dir1.astate <= scan_final_state;
      end else begin
        record.state_line.dir0.astate <= scan_final_state;
      end
    end

    // END tells whether the flow keeps its holder. The task's own frame
    // completes after the run, so it takes the verdict that the read-back
    // scans left on the flow.
    if (deliver_take && dlv.kind == DLV_END) begin
      record.state_line.holder_valid <= dlv.holding;
      if (!dlv.holding) begin
        record.state_line.holder <= '0;
      end
      frame_verdict <= verdict_max(frame_verdict, record.state_line.verdict);
    end

    if (state == LANE_VERDICT) begin
      frame_verdict <= job_drop ? VERDICT_DROP : verdict_max(record.state_line.verdict, job_floor);
    end

    if (state == LANE_CLOSE_CHECK && packet) begin
      flow_active <= record.state_line.state != FLOW_CLOSED;
    end

    if (state == LANE_READBACK_DROP) begin
      readback_verdict <= VERDICT_DROP;
    end else if (state == LANE_READBACK_VERDICT) begin
      readback_verdict <= record.state_line.verdict;
    end

    if (state == LANE_CONTROL_ELAPSED) begin
      elapsed_low <= {1'b0, task_stamp[ELAPSED_HALF_W-1:0]} -
          {1'b0, record.state_line.last_time[ELAPSED_HALF_W-1:0]};
      elapsed_high_no_borrow <= task_stamp[LAST_TIME_W-1:ELAPSED_HALF_W] -
          record.state_line.last_time[LAST_TIME_W-1:ELAPSED_HALF_W];
      elapsed_high_borrow <= task_stamp[LAST_TIME_W-1:ELAPSED_HALF_W] +
          ~record.state_line.last_time[LAST_TIME_W-1:ELAPSED_HALF_W];
      span_aged <= span_age;
    end

    if (state == LANE_CONTROL_COMPARE) begin
      frame_verdict <= record.state_line.verdict;
      flow_active   <= (kind != TASK_EXPIRY) || !expired;
      if (end_job) begin
        record.state_line.flags.untracked <= 1'b1;
      end
      if (kind == TASK_EXPIRY && expired) begin
        record.state_line.state <= FLOW_CLOSED;
      end

      // A direction aged out by RETAIN_AGE moves its acknowledgement point
      // to its scan point, and the completion takes its span to the store
      if (kind == TASK_RET_AGE) begin
        for (int dir = 0; dir < 2; dir++) begin
          if (span_aged[dir]) begin
            task_ret.released[dir] <= 1'b1;
            task_ret.span[dir] <= byte_span(
                dir == 1 ? record.state_line.dir1 : record.state_line.dir0
            );
          end
        end
        if (span_aged[0]) begin
          record.state_line.dir0.retainer     <= '0;
          record.state_line.dir0.scan_page    <= '0;
          record.state_line.dir0.ack_distance <= '0;
        end
        if (span_aged[1]) begin
          record.state_line.dir1.retainer     <= '0;
          record.state_line.dir1.scan_page    <= '0;
          record.state_line.dir1.ack_distance <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  logic readback_desc;

  assign readback_desc = state == LANE_READBACK_DESC;

  assign record_read = (state inside {LANE_FETCH, LANE_STASH, LANE_REUSE}) && !record_requested;
  assign record_read_index = {state inside {LANE_STASH, LANE_REUSE}, cell_index};
  assign record_write = (state == LANE_WRITE) && !event_valid;
  assign record_write_data = record;

  assign desc_req_valid = ((state == LANE_FETCH && packet) || readback_desc) && !desc_requested;
  assign desc_req_handle = readback_desc ? readback_handle : handle;

  assign stash_clear = state == LANE_RESOLVE;
  assign slot_write = (state == LANE_RESOLVE) && stash_found;
  assign reuse = (state == LANE_RESOLVE) && stash_found && completes_handshake;
  assign slot_write_valid = stash_slot_valid;
  assign slot_write_slot = stash_slot;

  assign tcp_request = state == LANE_TCP_REQUEST && !event_valid;
  assign tcp_readback = delivering && !delivery_skip;
  assign tcp_skip = delivering && delivery_skip;
  // A parked context whose retried insert has given the cell a slot is
  // parked no longer, although its record still carries the flag
  always_comb begin
    tcp_line = record.state_line;
    if (cell_slot_valid) begin
      tcp_line.flags.parked = 1'b0;
    end
  end
  assign tcp_is_tcp = desc_is_tcp;
  assign tcp_dir = desc_dir;
  assign tcp_initiator = record.key_line.flags[KEY_LINE_INITIATOR];
  assign tcp_header = desc_tcp;
  assign tcp_payload_len = desc_payload_len;
  assign tcp_data_seq = desc_data_seq;
  assign tcp_data_end = desc_data_end;
  assign tcp_timestamp = desc_timestamp;

  assign scan_start = state == LANE_SCAN_START;
  assign scan_page = PAGE_W'(delivering ? readback_handle : handle);
  assign scan_byte = LEN_W'(desc_payload_offset) + job_skip;
  assign scan_length = job_length;
  assign scan_state = desc_dir ? record.state_line.dir1.astate : record.state_line.dir0.astate;

  assign header_dir = 8'(desc_dir);
  assign header_slot = slot_word;
  assign header_flow_id = record.key_line.flow_id;
  assign header_timestamp = desc_timestamp;

  // Segment store
  logic [SEQ_W-1:0] scan_point;

  assign scan_point = desc_dir ? record.state_line.dir1.next_seq : record.state_line.dir0.next_seq;

  assign hold_valid = state == LANE_HOLD_REQUEST;
  assign hold_req = '{
          cell_index: cell_index,
          holder_valid: record.state_line.holder_valid,
          holder: record.state_line.holder,
          slot_valid: cell_slot_valid,
          slot: cell_slot,
          flow_id: record.key_line.flow_id,
          dir: desc_dir,
          scan_point: scan_point,
          seq: desc_tcp.seq,
          length: desc_payload_len,
          fin: desc_tcp.flags[TCP_FIN],
          handle: handle,
          frame_len: desc_frame_len,
          payload_offset: desc_payload_offset,
          tcp_flags: desc_tcp.flags,
          timestamp: desc_timestamp
      };

  // An advance gives the segment's payload range; its FIN is not compared
  logic [SEQ_W-1:0] advance_end;

  assign advance_end = desc_tcp.seq + SEQ_W'(desc_payload_len);

  assign flow_valid  = state == LANE_FLOW_REQUEST;
  always_comb begin
    flow_req              = '0;
    flow_req.op           = flow_op;
    flow_req.cell_index   = cell_index;
    flow_req.holder_valid = record.state_line.holder_valid;
    flow_req.holder       = record.state_line.holder;
    flow_req.flow_id      = record.key_line.flow_id;
    flow_req.tag          = EVICT_W'(handle);
    flow_req.dir          = desc_dir;
    flow_req.handle       = handle;
    flow_req.seq          = record.state_line.dir0.next_seq;
    flow_req.end_seq      = record.state_line.dir1.next_seq;
    if (flow_op == SEGOP_ADVANCE) begin
      flow_req.seq            = desc_tcp.seq;
      flow_req.end_seq        = advance_end;
      flow_req.payload_offset = desc_payload_offset;
    end
  end

  assign dlv_pop = deliver_take;

  // Retained store
  logic [HANDLE_W-1:0] frame_handle;
  logic [   LEN_W-1:0] payload_start;

  assign frame_handle  = delivering ? readback_handle : handle;
  assign payload_start = LEN_W'(desc_payload_offset);

  // The request is built into a register in the first cycle of
  // LANE_RET_REQUEST and offered from the second
  hd_ret_req_t ret_build;
  logic        ret_staged;

  assign ret_valid = state == LANE_RET_REQUEST && ret_staged && !event_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || state != LANE_RET_REQUEST || ret_grant) begin
      ret_staged <= 1'b0;
    end else begin
      ret_staged <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state == LANE_RET_REQUEST && !ret_staged) begin
      ret_req <= ret_build;
    end
  end

  always_comb begin
    ret_build            = '0;
    ret_build.cell_index = cell_index;
    ret_build.handle     = frame_handle;
    case (ret_step)
      OP_COMPARE: begin
        ret_build.op     = RET_COMPARE;
        ret_build.span   = compare_span;
        ret_build.seq    = job_data_seq;
        ret_build.length = compare_length;
        ret_build.offset = payload_start;
      end
      OP_APPEND: begin
        ret_build.op     = RET_APPEND;
        ret_build.span   = sender_span;
        ret_build.seq    = sender_pre.next_seq;
        ret_build.length = job_length;
        ret_build.offset = payload_start + job_skip;
      end
      OP_SLIDE: begin
        ret_build.op   = RET_ACK;
        ret_build.span = sender_span;
        ret_build.seq  = slide_ack;
      end
      OP_EMPTY: begin
        ret_build.op   = RET_ACK;
        ret_build.span = sender_span;
        ret_build.seq  = sender_pre.next_seq;
      end
      OP_UNDO: begin
        ret_build.op     = RET_UNDO;
        ret_build.span   = undo_span;
        ret_build.seq    = sender_pre.next_seq;
        ret_build.length = job_length;
      end
      OP_ACK: begin
        ret_build.op   = RET_ACK;
        ret_build.span = receiver_span;
        ret_build.seq  = ack_target;
      end
      default: begin
        ret_build.op   = RET_RELEASE;
        ret_build.span = release_span;
        ret_build.seq  = release_span.scan_point;
      end
    endcase
  end

  // Completions; the task's own waits for its run to end
  logic readback_complete;

  assign readback_complete = state == LANE_READBACK_COMPLETE;

  assign cpl_valid = (state == LANE_COMPLETE) || readback_complete;
  always_comb begin
    cpl = '{
        engine: engine_index,
        cell_index: cell_index,
        kind: kind,
        handle: handle,
        has_frame: packet && !job_held,
        verdict: frame_verdict,
        flow_active: flow_active,
        readback: 1'b0,
        strip: packet && job_strip && !job_drop && frame_verdict != VERDICT_DROP,
        ret: task_ret
    };
    if (readback_complete) begin
      cpl.kind        = TASK_PACKET;
      cpl.handle      = readback_handle;
      cpl.has_frame   = 1'b1;
      cpl.verdict     = readback_verdict;
      cpl.flow_active = record.state_line.state != FLOW_CLOSED;
      cpl.readback    = 1'b1;
      cpl.strip       = 1'b0;
      cpl.ret         = '0;
    end
  end

  assign stat_out_of_window = tcp_result && !delivering && tcp_window_drop;
  assign stat_ack_ahead = tcp_result && !delivering && tcp_ack_ahead;
  // A SYN payload is counted in SYN_DATA instead
  assign stat_stripped = state == LANE_COMPLETE && cpl_ready && cpl.strip && !job_syn_data;
  assign stat_slide = ret_result && ret_step == OP_SLIDE;
  assign stat_window_drop = ret_result && ret_step == OP_APPEND && !retain_frame &&
      ret_rsp.outcome == RET_WINDOW;
  assign stat_full_drop = ret_result && ret_step == OP_APPEND && !retain_frame &&
      ret_rsp.outcome == RET_FULL;
  // A retransmission is counted once its comparison lets it leave
  assign stat_retransmit = ret_result && ret_step == OP_COMPARE && job_retransmit &&
      ret_rsp.outcome inside {RET_EQUAL, RET_ERROR};
  assign stat_held_drop = hold_result && hold_refused;

endmodule
