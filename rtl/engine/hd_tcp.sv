// =============================================================================
// hd_tcp.sv: per-direction TCP sequencer and segment classifier
// =============================================================================

// Four stages, one segment accepted every cycle: input register, sequence
// arithmetic, classification and state update, stream offset wrap. The
// sender's direction state is S and the other direction's is R. A read-back
// frame and a skipped range from the segment store only move the scan point,
// so they bypass the window, acknowledgement and accounting rules. The line
// that leaves assumes that every retained-store request of the segment
// succeeds; the lane keeps the old line when one of them drops the segment.
// A flow in a handshake state and a parked context hold no segments, and the
// payload of every SYN is removed or dropped, so none of them reaches either
// store.
module hd_tcp
  import hd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Policy
    input logic        window_check,
    input hd_verdict_e untracked_verdict,
    input hd_verdict_e syn_data_verdict,

    // Segment and flow state
    input logic                        in_valid,
    input logic                        in_lane,
    input logic                        in_readback,
    input logic                        in_skip,
    input hd_state_line_t              in_line,
    input logic                        in_is_tcp,
    input logic                        in_dir,
    // The direction of the handshake's initiator
    input logic                        in_initiator,
    // Timestamp options are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input hd_tcp_hdr_t                 in_tcp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [ LEN_W-1:0] in_payload_len,
    // The first payload sequence number and the end, summed by the lane
    input logic           [ SEQ_W-1:0] in_data_seq,
    input logic           [ SEQ_W-1:0] in_data_end,
    input logic           [TIME_W-1:0] in_timestamp,

    // Result
    output logic                       out_valid,
    output logic                       out_lane,
    output hd_state_line_t             out_line,
    output logic                       out_initiator,
    output logic                       out_scan,
    output logic           [LEN_W-1:0] out_scan_skip,
    output logic           [LEN_W-1:0] out_scan_length,
    output logic           [     63:0] out_base_offset,
    output hd_verdict_e                out_floor,
    output logic                       out_drop,
    output logic                       out_window_drop,
    output logic                       out_syn_data,
    output logic                       out_synack_drop,
    output logic                       out_early_drop,
    output logic                       out_parked_drop,
    output logic                       out_hold,
    output logic                       out_in_order,
    output logic                       out_retransmit,
    output logic                       out_untracked,

    // Retained copy
    output logic             out_ack_ahead,
    output logic             out_strip,
    output logic             out_compare,
    output logic [LEN_W-1:0] out_compare_length,
    output logic             out_append,
    output logic             out_ack_move,
    output logic             out_empty
);

  localparam logic [SEQ_W-1:0] ONE = SEQ_W'(1);
  localparam logic [3:0] WSCALE_MAX = 4'd14;

  // ---------------------------------------------------------------------------
  // Stage 0: input register
  // ---------------------------------------------------------------------------

  // The lane choice and its operand mux get this cycle, with the sums that
  // need no flow state, so each add of stage 1 starts from flops
  logic                        s0_valid;
  logic                        s0_lane;
  logic                        s0_readback;
  logic                        s0_skip;
  hd_state_line_t              s0_line;
  logic                        s0_is_tcp;
  logic                        s0_dir;
  logic                        s0_initiator;
  // The sender's and receiver's states, chosen here so that no select of the
  // direction stands ahead of the adds of stage 1
  hd_dir_state_t               s0_sender;
  hd_dir_state_t               s0_receiver;
  logic           [       7:0] s0_flags;
  logic           [ SEQ_W-1:0] s0_seq;
  logic           [ SEQ_W-1:0] s0_ack;
  logic           [ SEQ_W-1:0] s0_data_seq;
  logic           [ SEQ_W-1:0] s0_data_end;
  // The end past a FIN byte, for the advance over it
  logic           [ SEQ_W-1:0] s0_data_end_fin;
  logic           [      15:0] s0_window;
  logic                        s0_wscale_valid;
  logic           [       3:0] s0_wscale;
  logic           [ LEN_W-1:0] s0_payload_len;
  logic           [TIME_W-1:0] s0_timestamp;
  // The sender's window shifted by the receiver's scale
  logic           [ SEQ_W-1:0] s0_scaled_window;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
    end else begin
      s0_valid <= in_valid;
    end
  end

  // Segment sums and scaled window
  always_ff @(posedge clk) begin
    if (in_valid) begin
      s0_lane <= in_lane;
      s0_readback <= in_readback;
      s0_skip <= in_skip;
      s0_line <= in_line;
      s0_is_tcp <= in_is_tcp;
      s0_dir <= in_dir;
      s0_initiator <= in_initiator;
      s0_sender <= in_dir ? in_line.dir1 : in_line.dir0;
      s0_receiver <= in_dir ? in_line.dir0 : in_line.dir1;
      s0_flags <= in_is_tcp ? in_tcp.flags : '0;
      s0_seq <= in_tcp.seq;
      s0_ack <= in_tcp.ack;
      s0_data_seq <= in_data_seq;
      s0_data_end <= in_data_end;
      s0_data_end_fin <= in_data_end + ONE;
      s0_window <= in_tcp.window;
      s0_wscale_valid <= in_tcp.wscale_valid;
      s0_wscale <= in_tcp.wscale;
      s0_payload_len <= in_payload_len;
      s0_timestamp <= in_timestamp;
      s0_scaled_window <= in_dir ? SEQ_W'(in_line.dir1.window) << in_line.dir0.wscale :
          SEQ_W'(in_line.dir0.window) << in_line.dir1.wscale;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: sequence arithmetic
  // ---------------------------------------------------------------------------

  hd_dir_state_t             sender;
  hd_dir_state_t             receiver;
  logic          [SEQ_W-1:0] length32;

  assign sender   = s0_sender;
  assign receiver = s0_receiver;
  assign length32 = SEQ_W'(s0_payload_len);

  // The window of a SYN is not scaled. It is kept in units of the scale that
  // the SYN announces, rounded up, so that later segments use one rule. It
  // is taken here rather than at the input, where the lane choice leaves no
  // room for the shift.
  logic        syn;
  logic [ 3:0] syn_scale;
  logic [15:0] syn_mask;

  assign syn = s0_flags[TCP_SYN] && !s0_readback && !s0_skip;
  assign syn_scale = s0_wscale_valid ? s0_wscale : 4'd0;
  assign syn_mask = ~(16'hFFFF << syn_scale);

  // The window and acknowledgement tests need only the sign of a sum of
  // three or four terms and whether it is zero. The low half is summed here
  // with the borrow it passes up, from -2 to 1, and the high half once for
  // each borrow, so stage 2 only selects. One sum of all the terms was too
  // long a carry chain for the cycle.
  localparam int SEQ_HALF_W = SEQ_W / 2;
  localparam int BORROWS = 4;

  typedef struct packed {
    logic               low_zero;
    logic [1:0]         borrow;
    logic [BORROWS-1:0] high_negative;
    logic [BORROWS-1:0] high_zero;
  } split_sum_t;

  // add + more - subtract - less, where more is at most RET_DIST_W bits
  function automatic split_sum_t split_sum(logic [SEQ_W-1:0] add, logic [SEQ_W-1:0] subtract,
                                           logic [RET_DIST_W-1:0] more, logic [SEQ_W-1:0] less);
    split_sum_t                  result;
    logic       [SEQ_HALF_W+1:0] low;
    logic       [SEQ_HALF_W-1:0] base;
    logic       [SEQ_HALF_W-1:0] high;

    // Two bits above the low half hold the borrow in two's complement
    low = (SEQ_HALF_W + 2)'(add[SEQ_HALF_W-1:0]) - (SEQ_HALF_W + 2)'(subtract[SEQ_HALF_W-1:0]) +
        (SEQ_HALF_W + 2)'(more[SEQ_HALF_W-1:0]) - (SEQ_HALF_W + 2)'(less[SEQ_HALF_W-1:0]);
    base = add[SEQ_W-1:SEQ_HALF_W] - subtract[SEQ_W-1:SEQ_HALF_W] +
        SEQ_HALF_W'(more[RET_DIST_W-1:SEQ_HALF_W]) - less[SEQ_W-1:SEQ_HALF_W];
    result.low_zero = low[SEQ_HALF_W-1:0] == '0;
    result.borrow = low[SEQ_HALF_W+1:SEQ_HALF_W];

    // Indexed by the borrow's two bits: 0, 1, -2, -1
    for (int borrow = 0; borrow < BORROWS; borrow++) begin
      high = base + {{(SEQ_HALF_W - 2) {borrow[1]}}, borrow[1:0]};
      result.high_negative[borrow] = high[SEQ_HALF_W-1];
      result.high_zero[borrow] = high == '0;
    end
    return result;
  endfunction

  // Each reads the half of the fields that it needs
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic split_negative(split_sum_t sum);
    return sum.high_negative[sum.borrow];
  endfunction

  function automatic logic split_positive(split_sum_t sum);
    return !sum.high_negative[sum.borrow] && !(sum.low_zero && sum.high_zero[sum.borrow]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic                            s1_valid;
  logic                            s1_lane;
  logic                            s1_readback;
  logic                            s1_skip;
  hd_state_line_t                  s1_line;
  hd_dir_state_t                   s1_sender;
  hd_dir_state_t                   s1_receiver;
  logic                            s1_is_tcp;
  logic                            s1_dir;
  logic                            s1_initiator;
  logic                            s1_from_initiator;
  logic           [           7:0] s1_flags;
  logic           [     SEQ_W-1:0] s1_seq;
  logic           [     SEQ_W-1:0] s1_ack;
  logic                            s1_wscale_valid;
  logic           [           3:0] s1_wscale;
  logic           [     LEN_W-1:0] s1_length;
  logic           [    TIME_W-1:0] s1_timestamp;
  logic           [     SEQ_W-1:0] s1_data_seq;
  logic           [     SEQ_W-1:0] s1_data_end;
  logic           [     SEQ_W-1:0] s1_start_diff;
  logic           [     SEQ_W-1:0] s1_end_diff;
  logic           [     SEQ_W-1:0] s1_end_diff_fin;
  split_sum_t                      s1_window_sum;
  logic           [          15:0] s1_window;
  split_sum_t                      s1_start_ack_sum;
  split_sum_t                      s1_ack_scan_sum;
  split_sum_t                      s1_ack_point_sum;
  logic                            s1_keepalive;
  logic           [     SEQ_W-1:0] s1_ack_minus_one;
  logic           [     SEQ_W-1:0] s1_udp_end;
  logic           [     SEQ_W-1:0] s1_old_offset;
  logic                            s1_handshake_ack;
  logic                            s1_handshake_seq;
  logic                            s1_isn_held;
  logic           [RET_DIST_W-1:0] s1_fin_distance;
  logic           [RET_DIST_W-1:0] s1_ack_distance;
  logic                            s1_acks_receiver;
  logic           [          31:0] s1_packets;
  logic                            s1_has_data;
  logic                            s1_start_at_scan;
  logic                            s1_end_at_scan;
  logic                            s1_untracked;
  logic                            s1_closed;
  logic                            s1_expired;
  logic                            s1_state_new;
  logic                            s1_state_syn;
  logic                            s1_state_syn_rcvd;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= s0_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_valid) begin
      s1_lane <= s0_lane;
      s1_readback <= s0_readback;
      s1_skip <= s0_skip;
      s1_line <= s0_line;
      s1_sender <= sender;
      s1_receiver <= receiver;
      s1_is_tcp <= s0_is_tcp;
      s1_dir <= s0_dir;
      s1_initiator <= s0_initiator;
      s1_from_initiator <= s0_dir == s0_initiator;
      s1_flags <= s0_flags;
      s1_seq <= s0_seq;
      s1_ack <= s0_ack;
      s1_wscale_valid <= s0_wscale_valid;
      s1_wscale <= s0_wscale;
      s1_length <= s0_payload_len;
      s1_timestamp <= s0_timestamp;
      s1_data_seq <= s0_data_seq;
      s1_data_end <= s0_data_end;
      s1_start_diff <= s0_data_seq - sender.next_seq;
      s1_end_diff <= s0_data_end - sender.next_seq;
      s1_end_diff_fin <= s0_data_end_fin - sender.next_seq;
      s1_window_sum <= split_sum(
          s0_data_end, sender.next_seq, sender.ack_distance, s0_scaled_window
      );
      s1_window <= !syn ? s0_window : (s0_window >> syn_scale) + 16'((s0_window & syn_mask) != '0);
      s1_start_ack_sum <= split_sum(s0_data_seq, sender.next_seq, sender.ack_distance, '0);
      s1_ack_scan_sum <= split_sum(s0_ack, receiver.next_seq, '0, '0);
      s1_ack_point_sum <= split_sum(s0_ack, receiver.next_seq, receiver.ack_distance, '0);
      s1_keepalive <= (s0_payload_len == LEN_W'(1)) && (s0_data_seq + ONE == sender.next_seq);
      s1_ack_minus_one <= s0_ack - ONE;
      s1_udp_end <= sender.next_seq + length32;
      s1_old_offset <= sender.next_seq + ~sender.isn;
      s1_handshake_ack <= (s0_ack - receiver.isn) == ONE;
      s1_handshake_seq <= (s0_seq - sender.isn) == ONE;
      s1_isn_held <= sender.flags.isn_valid && (s0_seq == sender.isn);
      s1_fin_distance <= sender.ack_distance + 1'b1;
      s1_ack_distance <= RET_DIST_W'(receiver.next_seq - s0_ack);
      s1_acks_receiver <= s0_ack == receiver.next_seq;
      s1_packets <= sender.packets + 32'd1;
    end
  end

  // Decoded operands of stage 2. The flow state and the zero tests are taken
  // here so that the stage 2 priority chain starts from single flags.
  always_ff @(posedge clk) begin
    if (s0_valid) begin
      s1_has_data <= s0_payload_len != '0;
      s1_start_at_scan <= s0_data_seq == sender.next_seq;
      s1_end_at_scan <= s0_data_end == sender.next_seq;
      s1_untracked <= (s0_line.state == FLOW_UNTRACKED) || s0_line.flags.untracked;
      s1_closed <= s0_line.state == FLOW_CLOSED;
      s1_expired <= s0_line.state == FLOW_CLOSED && !s0_line.dir0.flags.rst_seen &&
          !s0_line.dir1.flags.rst_seen &&
          !(s0_line.dir0.flags.fin_acked && s0_line.dir1.flags.fin_acked);
      s1_state_new <= s0_line.state == FLOW_NEW;
      s1_state_syn <= s0_line.state inside {FLOW_SYN_SENT, FLOW_SYN_RCVD};
      s1_state_syn_rcvd <= s0_line.state == FLOW_SYN_RCVD;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: classification and state update
  // ---------------------------------------------------------------------------

  logic                       flag_syn;
  logic                       flag_ack;
  logic                       flag_rst;
  logic                       flag_fin;
  logic                       has_data;
  logic                       start_above;
  logic                       end_above;
  logic                       end_below;
  logic                       beyond_window;
  logic                       ack_beyond_scan;
  logic                       ack_beyond_point;
  logic                       below_window;
  logic                       untracked;
  logic                       closed;
  logic                       handshake;
  logic                       parked;
  logic                       synack_off;
  logic                       above_scan;
  logic                       syn_data_drop;

  hd_dir_state_t              next_sender;
  hd_dir_state_t              next_receiver;
  hd_flow_state_e             next_state;
  hd_flow_flags_t             next_flags;
  logic                       next_initiator;
  logic                       scan;
  logic           [LEN_W-1:0] scan_skip;
  logic           [LEN_W-1:0] scan_length;
  logic                       moved;
  logic           [SEQ_W-1:0] advance;
  logic                       fresh_isn;
  hd_verdict_e                floor;
  logic                       drop;
  logic                       window_drop;
  logic                       syn_data;
  logic                       synack_drop;
  logic                       early_drop;
  logic                       parked_drop;
  logic                       hold;
  logic                       in_order;
  logic                       retransmit;
  logic                       frame_untracked;
  logic                       rst_off_scan;
  logic                       expired;
  logic                       ack_ahead;
  logic                       ack_move;
  logic                       keepalive;
  logic                       below_ack;
  logic                       strip;
  logic                       compare;
  logic           [LEN_W-1:0] compare_length;
  logic                       append;
  logic                       empty;

  assign flag_syn = s1_flags[TCP_SYN];
  assign flag_ack = s1_flags[TCP_ACK];
  assign flag_rst = s1_flags[TCP_RST];
  assign flag_fin = s1_flags[TCP_FIN];
  assign has_data = s1_has_data;
  assign start_above = !s1_start_diff[SEQ_W-1] && !s1_start_at_scan;
  assign end_above = !s1_end_diff[SEQ_W-1] && !s1_end_at_scan;
  assign end_below = s1_end_diff[SEQ_W-1];
  assign beyond_window = split_positive(s1_window_sum);
  assign below_window = s1_start_diff[SEQ_W-1:SEQ_W-2] == 2'b10;
  assign keepalive = s1_keepalive;
  assign below_ack = split_negative(s1_start_ack_sum);
  assign ack_beyond_scan = split_positive(s1_ack_scan_sum);
  assign ack_beyond_point = split_positive(s1_ack_point_sum);
  assign untracked = s1_untracked;
  assign closed = s1_closed;
  assign expired = s1_expired;
  assign handshake = s1_state_new || s1_state_syn;
  assign parked = s1_line.flags.parked;
  assign synack_off = !s1_handshake_ack;
  assign above_scan = (has_data && start_above) ||
      (!has_data && flag_fin && !s1_sender.flags.fin_seen && end_above);
  assign syn_data_drop = syn_data_verdict == VERDICT_DROP;

  always_comb begin
    next_sender     = s1_sender;
    next_receiver   = s1_receiver;
    next_state      = s1_line.state;
    next_flags      = s1_line.flags;
    next_initiator  = s1_initiator;
    scan            = 1'b0;
    scan_skip       = '0;
    scan_length     = '0;
    moved           = 1'b0;
    advance         = '0;
    fresh_isn       = 1'b0;
    floor           = VERDICT_FORWARD;
    drop            = 1'b0;
    window_drop     = 1'b0;
    syn_data        = 1'b0;
    synack_drop     = 1'b0;
    early_drop      = 1'b0;
    parked_drop     = 1'b0;
    hold            = 1'b0;
    in_order        = 1'b0;
    retransmit      = 1'b0;
    frame_untracked = 1'b0;
    rst_off_scan    = 1'b0;
    ack_ahead       = 1'b0;
    ack_move        = 1'b0;
    strip           = 1'b0;
    compare         = 1'b0;
    compare_length  = '0;
    append          = 1'b0;
    empty           = 1'b0;

    // Accounting
    if (!s1_readback && !s1_skip) begin
      next_sender.packets   = s1_packets;
      next_sender.tcp_flags = s1_sender.tcp_flags | s1_flags;
    end

    if (s1_skip) begin
      // Skipped range: the scan point moves to its end, the automaton to the root
      if (start_above) begin
        moved                = 1'b1;
        advance              = s1_start_diff;
        next_sender.next_seq = s1_seq;
        next_sender.astate   = '0;
        empty                = 1'b1;
      end
    end else if (s1_readback) begin
      // Read-back frame: its bytes past the scan point, then its FIN
      if (has_data && end_above && !start_above) begin
        scan                 = 1'b1;
        append               = 1'b1;
        scan_skip            = LEN_W'(-s1_start_diff);
        scan_length          = LEN_W'(s1_end_diff);
        moved                = 1'b1;
        advance              = s1_end_diff;
        next_sender.next_seq = s1_data_end;
      end
      if (flag_fin && !s1_sender.flags.fin_seen && !end_below && !start_above) begin
        next_sender.flags.fin_seen = 1'b1;
        next_sender.next_seq       = s1_data_end + ONE;
        next_sender.ack_distance   = s1_fin_distance;
        moved                      = 1'b1;
        advance                    = s1_end_diff_fin;
      end
      if (next_state inside {FLOW_ESTABLISHED, FLOW_FIN_WAIT, FLOW_CLOSING}) begin
        if (next_sender.flags.fin_seen && next_receiver.flags.fin_seen) begin
          next_state = (next_sender.flags.fin_acked && next_receiver.flags.fin_acked) ?
              FLOW_CLOSED : FLOW_CLOSING;
        end else if (next_sender.flags.fin_seen || next_receiver.flags.fin_seen) begin
          next_state = FLOW_FIN_WAIT;
        end
      end
    end else if (untracked) begin
      frame_untracked = 1'b1;
      floor           = untracked_verdict;
    end else if (expired) begin
      // A frame that joins the cell after its expiry is kept in the counts
      // and last time, so the flow-end record holds it. Its payload is
      // scanned as the continued stream and moves the scan point, which
      // gives the byte count. The spans were released at the expiry, so
      // nothing is retained or compared.
      if (!s1_is_tcp && has_data) begin
        scan                 = 1'b1;
        scan_length          = s1_length;
        moved                = 1'b1;
        advance              = SEQ_W'(s1_length);
        next_sender.next_seq = s1_udp_end;
      end else if (has_data && end_above && !start_above) begin
        scan                 = 1'b1;
        scan_skip            = LEN_W'(-s1_start_diff);
        scan_length          = LEN_W'(s1_end_diff);
        moved                = 1'b1;
        advance              = s1_end_diff;
        next_sender.next_seq = s1_data_end;
      end
    end else if (closed) begin
      // Frames after a FIN or RST teardown leave the closed context as it was
      next_sender = s1_sender;
    end else if (!s1_is_tcp) begin
      // UDP stream in arrival order
      if (s1_state_new) begin
        next_state = FLOW_UDP;
      end
      if (has_data) begin
        scan                 = 1'b1;
        scan_length          = s1_length;
        moved                = 1'b1;
        advance              = SEQ_W'(s1_length);
        next_sender.next_seq = s1_udp_end;
      end
    end else if (s1_state_new && !flag_syn) begin
      // No record and not a handshake
      frame_untracked      = 1'b1;
      next_state           = FLOW_UNTRACKED;
      next_flags.untracked = 1'b1;
      floor                = untracked_verdict;
    end else if (flag_syn && flag_ack && s1_receiver.flags.isn_valid &&
                 s1_state_syn && synack_off) begin
      // The responder can't have received a SYN payload through the block
      drop        = 1'b1;
      synack_drop = 1'b1;
      next_sender = s1_sender;
    end else if (flag_syn && ((s1_state_new && !s1_sender.flags.isn_valid) ||
                              (flag_ack && s1_receiver.flags.isn_valid && s1_handshake_ack &&
                               !s1_from_initiator &&
                               s1_state_syn))) begin
      // SYN or SYN-ACK sets the sender's ISN. A later SYN-ACK of the
      // handshake with another ISN replaces the responder's, because the
      // initiator answers the last one it received. One with the ISN held
      // leaves the scan point, so bytes scanned after it are not scanned
      // again when they are resent.
      if (!s1_isn_held) begin
        fresh_isn                   = 1'b1;
        next_sender.isn             = s1_seq;
        next_sender.flags.isn_valid = 1'b1;
        next_sender.next_seq        = s1_data_seq;
        next_sender.wrap            = '0;
      end
      next_sender.wscale = s1_wscale_valid ? s1_wscale : 4'd0;
      next_state         = flag_ack ? FLOW_SYN_RCVD : FLOW_SYN_SENT;
      if (flag_ack) begin
        next_receiver.window = s1_window;
        if (!s1_wscale_valid) begin
          next_receiver.wscale = 4'd0;
        end
      end
      if (s1_state_new) begin
        next_initiator = flag_ack ? !s1_dir : s1_dir;
      end
      // A SYN-ACK without its SYN rebuilds the initiator. The initiator's
      // scale is unknown, so the largest is assumed when scaling is on, to
      // avoid dropping the responder's data for a window that is really open.
      if (flag_ack && s1_state_new) begin
        next_receiver.isn             = s1_ack_minus_one;
        next_receiver.flags.isn_valid = 1'b1;
        next_receiver.next_seq        = s1_ack;
        next_receiver.wrap            = '0;
        next_receiver.wscale          = s1_wscale_valid ? WSCALE_MAX : 4'd0;
      end
      syn_data = has_data;
    end else if (!s1_sender.flags.isn_valid) begin
      // The sender's handshake was not seen: only a refusing RST counts
      syn_data = flag_syn && has_data;
      if (flag_rst && flag_ack && s1_acks_receiver) begin
        next_state                 = FLOW_CLOSED;
        next_sender.flags.rst_seen = 1'b1;
      end
    end else if (flag_syn) begin
      // A repeated SYN never moves the scan point
      syn_data = has_data;
    end else if (flag_ack && s1_receiver.flags.isn_valid && ack_beyond_scan) begin
      // Acknowledges bytes that were never forwarded
      drop        = 1'b1;
      ack_ahead   = 1'b1;
      next_sender = s1_sender;
    end else if (window_check && s1_receiver.flags.isn_valid && (below_window || beyond_window))
    begin
      drop        = 1'b1;
      window_drop = 1'b1;
      next_sender = s1_sender;
    end else if (flag_rst) begin
      // Only an RST exactly at the scan point tears down; any other is
      // forwarded and changes no sequencing state
      if (s1_start_diff == '0) begin
        next_state                 = FLOW_CLOSED;
        next_sender.flags.rst_seen = 1'b1;
      end else begin
        rst_off_scan = 1'b1;
      end
    end else if (above_scan && (parked || handshake)) begin
      // Neither a parked nor a handshake context may hold segments
      drop        = 1'b1;
      parked_drop = parked;
      early_drop  = !parked;
      next_sender = s1_sender;
    end else begin
      // Data against the scan point; a segment above it goes to the store
      // with its FIN, which takes effect only when the segment is read back
      if ((has_data && start_above) ||
          (!has_data && flag_fin && !s1_sender.flags.fin_seen && end_above)) begin
        hold = 1'b1;
      end else if (has_data && (keepalive || below_ack)) begin
        // Acknowledged bytes leave without their payload. A segment that
        // only starts below the acknowledgement point is stripped whole, so
        // no byte that the copy can't check is forwarded.
        strip = 1'b1;
      end else if (has_data) begin
        if (s1_start_diff[SEQ_W-1]) begin
          compare        = 1'b1;
          compare_length = end_below ? s1_length : LEN_W'(-s1_start_diff);
        end
        if (!end_above) begin
          retransmit = 1'b1;
        end else begin
          scan                 = 1'b1;
          append               = 1'b1;
          in_order             = 1'b1;
          scan_skip            = LEN_W'(-s1_start_diff);
          scan_length          = LEN_W'(s1_end_diff);
          moved                = 1'b1;
          advance              = s1_end_diff;
          next_sender.next_seq = s1_data_end;
        end
      end

      // FIN in order, after the segment's data
      if (flag_fin && !strip && !s1_sender.flags.fin_seen && !end_below && !start_above) begin
        next_sender.flags.fin_seen = 1'b1;
        next_sender.next_seq       = s1_data_end + ONE;
        next_sender.ack_distance   = s1_fin_distance;
        in_order                   = 1'b1;
        moved                      = 1'b1;
        advance                    = s1_end_diff_fin;
      end

      // Acknowledgement
      if (flag_ack) begin
        next_receiver.window = s1_window;
        if (s1_receiver.flags.isn_valid && ack_beyond_point) begin
          ack_move                   = 1'b1;
          next_receiver.ack_distance = s1_ack_distance;
        end
        if (s1_receiver.flags.fin_seen && s1_acks_receiver) begin
          next_receiver.flags.fin_acked = 1'b1;
        end
        if (s1_state_syn_rcvd && s1_from_initiator && s1_handshake_ack && s1_handshake_seq) begin
          next_state = FLOW_ESTABLISHED;
        end
      end

      // Teardown by FIN in each direction and the last ACK
      if (next_state inside {FLOW_ESTABLISHED, FLOW_FIN_WAIT, FLOW_CLOSING}) begin
        if (next_sender.flags.fin_seen && next_receiver.flags.fin_seen) begin
          next_state = (next_sender.flags.fin_acked && next_receiver.flags.fin_acked) ?
              FLOW_CLOSED : FLOW_CLOSING;
        end else if (next_sender.flags.fin_seen || next_receiver.flags.fin_seen) begin
          next_state = FLOW_FIN_WAIT;
        end
      end

      // A stripped segment changes nothing of its own direction
      if (strip) begin
        next_sender = s1_sender;
      end

      // A context still in its handshake keeps no span
      if (next_state inside {FLOW_NEW, FLOW_SYN_SENT, FLOW_SYN_RCVD}) begin
        append = 1'b0;
      end
    end

    // A SYN payload leaves unscanned: removed with the verdict as the
    // frame's floor, or dropped with the frame. The lane keeps the old line
    // of a dropped frame, so the line is not restored here.
    if (syn_data) begin
      if (syn_data_drop) begin
        drop = 1'b1;
      end else begin
        strip = 1'b1;
        floor = syn_data_verdict;
      end
    end
  end

  logic                        s2_valid;
  logic                        s2_lane;
  hd_state_line_t              s2_line;
  hd_dir_state_t               s2_sender;
  hd_dir_state_t               s2_receiver;
  logic                        s2_dir;
  logic                        s2_initiator;
  logic                        s2_moved;
  logic           [ SEQ_W-1:0] s2_advance;
  logic           [ SEQ_W-1:0] s2_old_offset;
  logic           [WRAP_W-1:0] s2_wrap_next;
  logic                        s2_fresh_isn;
  logic                        s2_scan;
  logic           [ LEN_W-1:0] s2_scan_skip;
  logic           [ LEN_W-1:0] s2_scan_length;
  logic           [      63:0] s2_base_offset;
  hd_verdict_e                 s2_floor;
  logic                        s2_drop;
  logic                        s2_window_drop;
  logic                        s2_syn_data;
  logic                        s2_synack_drop;
  logic                        s2_early_drop;
  logic                        s2_parked_drop;
  logic                        s2_hold;
  logic                        s2_in_order;
  logic                        s2_retransmit;
  logic                        s2_untracked;
  logic                        s2_ack_ahead;
  logic                        s2_strip;
  logic                        s2_compare;
  logic           [ LEN_W-1:0] s2_compare_length;
  logic                        s2_append;
  logic                        s2_ack_move;
  logic                        s2_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_lane <= s1_lane;
      s2_line <= s1_line;
      s2_sender <= next_sender;
      s2_receiver <= next_receiver;
      s2_dir <= s1_dir;
      s2_initiator <= next_initiator;
      s2_moved <= moved;
      s2_advance <= advance;
      s2_old_offset <= s1_old_offset;
      s2_wrap_next <= s1_sender.wrap + WRAP_W'(1);
      s2_fresh_isn <= fresh_isn;
      s2_scan <= scan;
      s2_scan_skip <= scan_skip;
      s2_scan_length <= scan_length;
      s2_base_offset <= fresh_isn ? 64'd0 : {(64 - WRAP_W - SEQ_W)'(0), s1_sender.wrap, s1_old_offset};
      s2_floor <= floor;
      s2_drop <= drop;
      s2_window_drop <= window_drop;
      s2_syn_data <= syn_data;
      s2_synack_drop <= synack_drop;
      s2_early_drop <= early_drop;
      s2_parked_drop <= parked_drop;
      s2_hold <= hold;
      s2_in_order <= in_order;
      s2_retransmit <= retransmit;
      s2_untracked <= frame_untracked;
      s2_ack_ahead <= ack_ahead;
      s2_strip <= strip;
      s2_compare <= compare;
      s2_compare_length <= compare_length;
      s2_append <= append;
      s2_ack_move <= ack_move;
      s2_empty <= empty;
      s2_line.state <= next_state;
      s2_line.flags <= next_flags;
      // An RST off the scan point is counted but is not activity
      if (!drop && (!closed || expired) && !rst_off_scan && !s1_readback && !s1_skip) begin
        s2_line.last_time <= line_stamp(s1_timestamp);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: stream offset wrap
  // ---------------------------------------------------------------------------

  logic          [SEQ_W:0] offset_sum;
  hd_dir_state_t           final_sender;

  assign offset_sum = {1'b0, s2_old_offset} + {1'b0, s2_advance};

  always_comb begin
    final_sender = s2_sender;
    if (s2_moved && !s2_fresh_isn && offset_sum[SEQ_W]) begin
      final_sender.wrap = s2_wrap_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      out_lane <= s2_lane;
      out_line <= s2_line;
      out_initiator      <= s2_initiator &&
          (s2_line.state inside {FLOW_NEW, FLOW_SYN_SENT, FLOW_SYN_RCVD});
      out_line.dir0 <= s2_dir ? s2_receiver : final_sender;
      out_line.dir1 <= s2_dir ? final_sender : s2_receiver;
      out_scan <= s2_scan;
      out_scan_skip <= s2_scan_skip;
      out_scan_length <= s2_scan_length;
      out_base_offset <= s2_base_offset;
      out_floor <= s2_floor;
      out_drop <= s2_drop;
      out_window_drop <= s2_window_drop;
      out_syn_data <= s2_syn_data;
      out_synack_drop <= s2_synack_drop;
      out_early_drop <= s2_early_drop;
      out_parked_drop <= s2_parked_drop;
      out_hold <= s2_hold;
      out_in_order <= s2_in_order;
      out_retransmit <= s2_retransmit;
      out_untracked <= s2_untracked;
      out_ack_ahead <= s2_ack_ahead;
      out_strip <= s2_strip;
      out_compare <= s2_compare;
      out_compare_length <= s2_compare_length;
      out_append <= s2_append;
      out_ack_move <= s2_ack_move;
      out_empty <= s2_empty;
    end
  end

endmodule
