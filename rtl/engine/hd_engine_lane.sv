// =============================================================================
// hd_engine_lane.sv: task control of one lane
// =============================================================================

// A lane runs one task at a time. It holds a working copy of the cell_index record
// and writes it back whole before the completion, so a snapshot sees either
// the record before the task or after it.
module hd_engine_lane
  import hd_pkg::*;
#(
    localparam int RECORD_INDEX_W = CELL_W + 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic [ENGINE_W-1:0] engine_index,
    input logic [        31:0] timeout_established,
    input logic [        31:0] timeout_closing,
    input logic [        31:0] timeout_closed,
    input logic [        31:0] timeout_udp,
    input logic [  TIME_W-1:0] now,
    input logic [  LOAD_W-1:0] load_number,

    // Dispatch
    input  logic                         disp_valid,
    input  logic          [  CELL_W-1:0] disp_cell,
    input  hd_task_kind_e                disp_kind,
    input  logic          [HANDLE_W-1:0] disp_handle,
    input  logic                         disp_reread,
    output logic                         idle,
    output logic          [  CELL_W-1:0] cell_index,

    // Cell slot and reread result
    input  logic              cell_slot_valid,
    input  logic [SLOT_W-1:0] cell_slot,
    input  logic              stash_found,
    input  logic              stash_slot_valid,
    input  logic [SLOT_W-1:0] stash_slot,
    output logic              stash_clear,
    output logic              slot_write,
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
    output hd_state_line_t              tcp_line,
    output logic                        tcp_is_tcp,
    output logic                        tcp_dir,
    output hd_tcp_hdr_t                 tcp_header,
    output logic           [ LEN_W-1:0] tcp_payload_len,
    output logic           [TIME_W-1:0] tcp_timestamp,

    // Sequencer result
    input logic                       tcp_done,
    input hd_state_line_t             tcp_out_line,
    input logic                       tcp_scan,
    input logic           [LEN_W-1:0] tcp_scan_skip,
    input logic           [LEN_W-1:0] tcp_scan_length,
    input logic           [     63:0] tcp_base_offset,
    input hd_verdict_e                tcp_floor,
    input logic                       tcp_drop,
    input logic                       tcp_syn_data,
    input logic                       tcp_gap,
    input logic           [SEQ_W-1:0] tcp_gap_seq,
    input logic           [SEQ_W-1:0] tcp_gap_length,
    input logic                       tcp_retransmit,
    input logic                       tcp_held_drop,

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
    output logic stat_held_drop
);

  // Idle time in halves
  localparam int TIME_HALF_W = TIME_W / 2;

  typedef enum logic [3:0] {
    LANE_IDLE,
    LANE_FETCH,
    LANE_RESOLVE,
    LANE_STASH,
    LANE_TCP_REQUEST,
    LANE_TCP_WAIT,
    LANE_SCAN_START,
    LANE_SCAN_WAIT,
    LANE_FINISH,
    LANE_CONTROL_ELAPSED,
    LANE_CONTROL_COMPARE,
    LANE_WRITE,
    LANE_COMPLETE,
    LANE_REUSE
  } lane_state_e;

  lane_state_e                  state;

  // ---------------------------------------------------------------------------
  // Task registers
  // ---------------------------------------------------------------------------

  hd_task_kind_e                kind;
  logic          [HANDLE_W-1:0] handle;
  logic                         reread;
  logic                         packet;
  hd_record_t                   record;

  logic                         record_requested;
  logic                         record_have;
  logic                         desc_requested;
  logic                         desc_have;

  // Descriptor fields that the task uses
  logic                         desc_dir;
  logic                         desc_is_tcp;
  hd_tcp_hdr_t                  desc_tcp;
  logic          [         7:0] desc_payload_offset;
  logic          [   LEN_W-1:0] desc_payload_len;
  logic          [  TIME_W-1:0] desc_timestamp;

  // Sequencer result kept for the scan and the completion
  logic          [   LEN_W-1:0] job_skip;
  logic          [   LEN_W-1:0] job_length;
  hd_verdict_e                  job_floor;
  logic                         job_drop;
  logic                         flow_active;
  hd_verdict_e                  frame_verdict;

  assign packet = kind == TASK_PACKET;
  assign idle   = state == LANE_IDLE;

  // ---------------------------------------------------------------------------
  // Half-open resolution
  // ---------------------------------------------------------------------------

  // The half-open context wins a reread only when this packet completes its
  // handshake: it acknowledges the responder's ISN and follows the initiator's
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
      desc_tcp.flags[TCP_ACK] && !desc_tcp.flags[TCP_SYN] &&
      (desc_tcp.ack == receiver_isn + SEQ_W'(1)) && (desc_tcp.seq == sender_isn + SEQ_W'(1));

  // ---------------------------------------------------------------------------
  // Expiry
  // ---------------------------------------------------------------------------

  // The idle time is taken in two halves. Both high-half differences, with
  // and without the borrow, are registered beside the low half, so the
  // comparison cycle only picks one and holds no subtraction.
  logic [           31:0] timeout;
  logic [  TIME_HALF_W:0] elapsed_low;
  logic [TIME_HALF_W-1:0] elapsed_high_no_borrow;
  logic [TIME_HALF_W-1:0] elapsed_high_borrow;
  logic [TIME_HALF_W-1:0] elapsed_high;
  logic [TIME_HALF_W-1:0] now_low;
  logic [TIME_HALF_W-1:0] now_high;
  logic [TIME_HALF_W-1:0] last_low;
  logic [TIME_HALF_W-1:0] last_high;
  logic                   expired;

  assign now_low = now[TIME_HALF_W-1:0];
  assign now_high = now[TIME_W-1:TIME_HALF_W];
  assign last_low = record.state_line.last_time[TIME_HALF_W-1:0];
  assign last_high = record.state_line.last_time[TIME_W-1:TIME_HALF_W];
  assign elapsed_high = elapsed_low[TIME_HALF_W] ? elapsed_high_borrow : elapsed_high_no_borrow;

  // Timeouts count units of 1,024 ns
  logic [TIME_W-1:0] timeout_ns;

  assign timeout_ns = {22'd0, timeout, 10'd0};
  assign expired = (elapsed_high > timeout_ns[TIME_W-1:TIME_HALF_W]) ||
      ((elapsed_high == timeout_ns[TIME_W-1:TIME_HALF_W]) &&
       (elapsed_low[TIME_HALF_W-1:0] >= timeout_ns[TIME_HALF_W-1:0]));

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

  logic           [31:0] slot_word;
  hd_event_t             alert_event;
  hd_event_t             gap_event;
  hd_alert_body_t        alert_body;
  hd_alert_body_t        gap_body;
  hd_alert_e             alert_code;
  logic                  half_open_lost;

  assign slot_word = cell_slot_valid ? 32'(cell_slot) : 32'hFFFF_FFFF;

  always_comb begin
    alert_body              = '0;
    alert_body.key          = record.key_line.key;
    alert_body.dir          = 8'(desc_dir);
    alert_body.seq          = desc_tcp.seq;
    alert_body.length       = SEQ_W'(desc_payload_len);

    alert_event             = '0;
    alert_event.hdr.kind    = EVENT_ALERT;
    alert_event.hdr.reason  = alert_code;
    alert_event.hdr.slot    = slot_word;
    alert_event.hdr.flow_id = record.key_line.flow_id;
    alert_event.hdr.time_ns = desc_timestamp;
    alert_event.body        = alert_body;

    gap_body                = '0;
    gap_body.key            = record.key_line.key;
    gap_body.dir            = 8'(desc_dir);
    gap_body.seq            = tcp_gap_seq;
    gap_body.length         = tcp_gap_length;

    gap_event               = '0;
    gap_event.hdr.kind      = EVENT_ALERT;
    gap_event.hdr.reason    = ALERT_GAP;
    gap_event.hdr.slot      = slot_word;
    gap_event.hdr.flow_id   = record.key_line.flow_id;
    gap_event.hdr.time_ns   = desc_timestamp;
    gap_event.body          = gap_body;
  end

  assign alert_code = half_open_lost ? ALERT_HALF_OPEN_LOST : ALERT_SYN_DATA;

  // Flow-end record of the record that a completed handshake replaces
  /* verilator lint_off UNUSEDSIGNAL */
  hd_record_t   old_record;
  /* verilator lint_on UNUSEDSIGNAL */
  hd_event_t    reuse_event;
  hd_end_body_t reuse_body;

  assign old_record = record_read_data;

  always_comb begin
    reuse_body                = '0;
    reuse_body.key            = old_record.key_line.key;
    reuse_body.first_time     = old_record.key_line.created;
    reuse_body.last_time      = old_record.state_line.last_time;
    reuse_body.dir0.packets   = old_record.state_line.dir0.packets;
    reuse_body.dir0.bytes     = 64'(old_record.state_line.dir0.bytes);
    reuse_body.dir0.tcp_flags = old_record.state_line.dir0.tcp_flags;
    reuse_body.dir1.packets   = old_record.state_line.dir1.packets;
    reuse_body.dir1.bytes     = 64'(old_record.state_line.dir1.bytes);
    reuse_body.dir1.tcp_flags = old_record.state_line.dir1.tcp_flags;

    reuse_event               = '0;
    reuse_event.hdr.kind      = EVENT_FLOW_END;
    reuse_event.hdr.reason    = END_REUSE;
    reuse_event.hdr.slot      = slot_word;
    reuse_event.hdr.flow_id   = old_record.key_line.flow_id;
    reuse_event.hdr.time_ns   = now;
    reuse_event.body          = reuse_body;
  end
  assign half_open_lost = state == LANE_STASH;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  logic tcp_result;
  logic fetch_complete;

  assign tcp_result = (state == LANE_TCP_WAIT) && tcp_done;
  assign fetch_complete = record_have && (desc_have || !packet);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state            <= LANE_IDLE;
      record_requested <= 1'b0;
      record_have      <= 1'b0;
      desc_requested   <= 1'b0;
      desc_have        <= 1'b0;
      event_valid      <= 1'b0;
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
            event_valid <= tcp_syn_data || tcp_gap;
            state       <= (tcp_scan && !tcp_drop) ? LANE_SCAN_START : LANE_FINISH;
          end
        end

        LANE_SCAN_START: state <= LANE_SCAN_WAIT;

        LANE_SCAN_WAIT: begin
          if (scan_done) begin
            state <= LANE_FINISH;
          end
        end

        LANE_FINISH: state <= LANE_WRITE;

        LANE_CONTROL_ELAPSED: state <= LANE_CONTROL_COMPARE;

        LANE_CONTROL_COMPARE: state <= LANE_WRITE;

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

  always_ff @(posedge clk) begin
    if (state == LANE_IDLE && disp_valid) begin
      cell_index <= disp_cell;
      kind <= disp_kind;
      handle <= disp_handle;
      reread <= disp_reread;
    end

    if (desc_rsp_valid) begin
      desc_dir            <= desc_rsp.dir;
      desc_is_tcp         <= desc_rsp.is_tcp;
      desc_tcp            <= desc_rsp.tcp;
      desc_payload_offset <= desc_rsp.payload_offset;
      desc_payload_len    <= desc_rsp.payload_len;
      desc_timestamp      <= desc_rsp.timestamp;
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

    // An event is loaded only while none is pending
    if (state == LANE_STASH && record_read_valid) begin
      event_rec <= alert_event;
    end else if (state == LANE_REUSE && record_read_valid) begin
      event_rec <= reuse_event;
    end else if (tcp_result) begin
      event_rec <= tcp_gap ? gap_event : alert_event;
    end

    if (tcp_result) begin
      record.state_line  <= tcp_out_line;
      job_skip           <= tcp_scan_skip;
      job_length         <= tcp_scan_length;
      job_floor          <= tcp_floor;
      job_drop           <= tcp_drop;
      header_base_offset <= tcp_base_offset;
    end

    if (state == LANE_SCAN_WAIT && scan_done) begin
      record.state_line.verdict <= verdict_max(record.state_line.verdict, scan_verdict);
      if (desc_dir) begin
        record.state_line.dir1.astate <= scan_final_state;
      end else begin
        record.state_line.dir0.astate <= scan_final_state;
      end
    end

    if (state == LANE_FINISH) begin
      frame_verdict <= job_drop ? VERDICT_DROP : verdict_max(record.state_line.verdict, job_floor);
      flow_active   <= record.state_line.state != FLOW_CLOSED;
    end

    if (state == LANE_CONTROL_ELAPSED) begin
      elapsed_low            <= {1'b0, now_low} - {1'b0, last_low};
      elapsed_high_no_borrow <= now_high - last_high;
      elapsed_high_borrow    <= now_high + ~last_high;
    end

    if (state == LANE_CONTROL_COMPARE) begin
      frame_verdict <= record.state_line.verdict;
      flow_active   <= (kind != TASK_EXPIRY) || !expired;
      if (kind == TASK_EXPIRY && expired) begin
        record.state_line.state <= FLOW_CLOSED;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  assign record_read = (state inside {LANE_FETCH, LANE_STASH, LANE_REUSE}) && !record_requested;
  assign record_read_index = {state inside {LANE_STASH, LANE_REUSE}, cell_index};
  assign record_write = (state == LANE_WRITE) && !event_valid;
  assign record_write_data = record;

  assign desc_req_valid = (state == LANE_FETCH) && packet && !desc_requested;
  assign desc_req_handle = handle;

  assign stash_clear = state == LANE_RESOLVE;
  assign slot_write = (state == LANE_RESOLVE) && stash_found;
  assign slot_write_valid = stash_slot_valid;
  assign slot_write_slot = stash_slot;

  assign tcp_request = state == LANE_TCP_REQUEST && !event_valid;
  assign tcp_line = record.state_line;
  assign tcp_is_tcp = desc_is_tcp;
  assign tcp_dir = desc_dir;
  assign tcp_header = desc_tcp;
  assign tcp_payload_len = desc_payload_len;
  assign tcp_timestamp = desc_timestamp;

  assign scan_start = state == LANE_SCAN_START;
  assign scan_page = PAGE_W'(handle);
  assign scan_byte = LEN_W'(desc_payload_offset) + job_skip;
  assign scan_length = job_length;
  assign scan_state = desc_dir ? record.state_line.dir1.astate : record.state_line.dir0.astate;

  assign header_dir = 8'(desc_dir);
  assign header_slot = slot_word;
  assign header_flow_id = record.key_line.flow_id;
  assign header_timestamp = desc_timestamp;

  assign cpl_valid = state == LANE_COMPLETE;
  assign cpl = '{
          engine: engine_index,
          cell_index: cell_index,
          kind: kind,
          handle: handle,
          has_frame: packet,
          verdict: frame_verdict,
          flow_active: flow_active,
          readback: 1'b0,
          strip: 1'b0
      };

  assign stat_out_of_window = tcp_result && tcp_drop;
  assign stat_retransmit = tcp_result && tcp_retransmit;
  assign stat_held_drop = tcp_result && tcp_held_drop;

endmodule
