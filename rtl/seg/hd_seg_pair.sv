// =============================================================================
// hd_seg_pair.sv: held frame comparison and deliveries to the lanes
// =============================================================================

// Each read-back slot keeps back up to two written frames of its run, the
// last kept frames, until the frames after them are in the frame store too.
// A frame that arrives is compared with the last kept frame where they
// overlap, and then with the kept frame before it where that one reaches
// further or the last was dropped. Of a differing pair the frame of higher
// rank (the later arrival in the run) is dropped. Frames leave in sequence
// order, so a dropped frame waits behind every kept frame below it, and a
// slot never keeps more than two frames back: the lowest is delivered first.
// The lane's scan point is kept per slot, so a frame behind a dropped one
// gets its skip count from the bytes actually scanned.
module hd_seg_pair
  import hd_pkg::*;
  import hd_seg_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // Frames from the writer
    input  logic                        entry_valid,
    output logic                        entry_room,
    input  seg_pair_t                   entry,
    // Comparison of two frames
    output logic                        compare_valid,
    input  logic                        compare_ready,
    output seg_cmp_t                    compare_job,
    input  logic                        compare_done,
    input  logic                        compare_differs,
    // Skips and ends of the walker, behind these deliveries
    input  logic                        walker_wants,
    input  logic      [   ENGINE_W-1:0] walker_engine,
    input  hd_dlv_t                     walker_dlv,
    output logic                        deliver_busy,
    output logic      [    ENGINES-1:0] dlv_valid,
    output hd_dlv_t                     dlv,
    // Frames delivered, for the walker's counts
    output logic                        delivered,
    output logic                        delivered_skip,
    output logic      [READ_SLOT_W-1:0] delivered_slot,
    output logic                        fix_valid,
    output logic      [READ_SLOT_W-1:0] fix_slot,
    output logic                        fix_dir,
    output logic      [      SEQ_W-1:0] fix_point,
    // A frame dropped for its difference, counted as a conflict
    output logic                        dropped,
    // A frame lost to an HBM error, and the range it leaves unscanned
    input  logic                        lost_room,
    output logic                        lost,
    output logic      [READ_SLOT_W-1:0] lost_slot,
    output logic                        lost_dir,
    output logic      [      SEQ_W-1:0] lost_seq,
    output logic      [      SEQ_W-1:0] lost_end,
    output logic      [      SEQ_W-1:0] lost_lane
);

  // Slot rows padded to a power of two, so no index passes the end
  localparam int SLOT_ROWS = 1 << READ_SLOT_W;
  // Frames a slot keeps back between arrivals, and the working list with
  // the frame that arrived
  localparam int BACK = 2;
  localparam int LIST = BACK + 1;

  // A frame of a slot's list. The list is in sequence order, its first
  // frame is kept, and the frame that arrived is its last.
  typedef struct packed {
    logic                dir;
    logic [HANDLE_W-1:0] handle;
    logic [SEQ_W-1:0]    seq;
    logic [LEN_W-1:0]    length;
    logic                fin;
    logic [7:0]          payload_offset;
    logic [FRAMES_W-1:0] rank;
  } listed_t;

  typedef enum logic [2:0] {
    PAIR_IDLE    = 3'd0,
    PAIR_CHECK   = 3'd1,
    PAIR_COMPARE = 3'd2,
    PAIR_WAIT    = 3'd3,
    PAIR_ACT     = 3'd4
  } pair_state_e;

  typedef enum logic [1:0] {
    ACT_KEEP = 2'd0,
    ACT_DROP = 2'd1,
    ACT_SKIP = 2'd2
  } action_e;

  function automatic logic [SEQ_W-1:0] span_of(logic [LEN_W-1:0] length, logic fin);
    return SEQ_W'(length) + SEQ_W'(fin);
  endfunction

  function automatic logic [SEQ_W-1:0] seq_max(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b);
    return ($signed(a - b) > 0) ? a : b;
  endfunction

  // Each takes only some fields of its frame
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SEQ_W-1:0] end_of(listed_t frame);
    return frame.seq + SEQ_W'(frame.length);
  endfunction

  function automatic listed_t listed(seg_pair_t frame);
    return '{
        dir: frame.dir,
        handle: frame.handle,
        seq: frame.seq,
        length: frame.length,
        fin: frame.fin,
        payload_offset: frame.payload_offset,
        rank: frame.rank
    };
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Frames waiting
  // ---------------------------------------------------------------------------

  logic      head_valid;
  logic      head_pop;
  seg_pair_t head;

  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH($bits(seg_pair_t)),
      .DEPTH(4)
  ) u_entries (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (entry_valid),
      .in_ready (entry_room),
      .in_data  (entry),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Frames kept back and lane scan points, per slot
  // ---------------------------------------------------------------------------

  // Only the second frame kept back can be a dropped one, waiting behind the
  // first
  listed_t     [SLOT_ROWS-1:0][BACK-1:0]            back;
  logic        [SLOT_ROWS-1:0][BACK-1:0]            back_valid;
  logic        [SLOT_ROWS-1:0]                      back_drop;
  logic        [SLOT_ROWS-1:0][    SEQ_W-1:0]       lane_point;

  pair_state_e                                      state;
  // The frame that arrived, for its slot, lane and place in the run; the
  // list holds its frame fields
  /* verilator lint_off UNUSEDSIGNAL */
  seg_pair_t                                        arrived;
  /* verilator lint_on UNUSEDSIGNAL */
  listed_t     [     LIST-1:0]                      list;
  logic        [     LIST-1:0]                      list_valid;
  logic        [     LIST-1:0]                      list_drop;
  logic        [          1:0]                      arrived_index;
  // The list padded to four entries for reads by arrived_index
  listed_t     [          3:0]                      list_padded;
  logic        [          3:0]                      drop_padded;
  // The last kept frame to compare with first, and whether the one before
  // it is kept too
  logic                                             last_valid;
  logic                                             last_index;
  logic                                             before_valid;
  logic        [          1:0]                      stage;
  logic        [          1:0]                      target;
  logic        [    SEQ_W-1:0]                      lane;

  assign head_pop = state == PAIR_IDLE && head_valid;

  // ---------------------------------------------------------------------------
  // Comparisons
  // ---------------------------------------------------------------------------

  listed_t newest;
  logic    compare_last;
  logic    compare_before;

  assign list_padded = {{($bits(listed_t) * (4 - LIST)) {1'b0}}, list};
  assign drop_padded = {{(4 - LIST) {1'b0}}, list_drop};
  assign newest = list_padded[arrived_index];

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic overlaps(listed_t first, listed_t second);
    return first.length != '0 && second.length != '0 &&
        $signed(second.seq - end_of(first)) < 0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The frame before the last kept one is compared where the last was
  // dropped or ends below it, since the bytes both keep are equal
  assign compare_last = stage == 2'd0 && last_valid && !arrived.error &&
      overlaps(list[last_index], newest);
  assign compare_before = stage != 2'd2 && before_valid && !arrived.error &&
      !drop_padded[arrived_index] && overlaps(list[0], newest) &&
      (list_drop[1] || $signed(end_of(list[0]) - end_of(list[1])) > 0);

  assign compare_valid = state == PAIR_COMPARE;
  assign compare_job = '{
          keep: 1'b1,
          slot: arrived.slot,
          segment_handle: list_padded[target].handle,
          segment_offset: list_padded[target].payload_offset,
          segment_seq: list_padded[target].seq,
          segment_end: end_of(list_padded[target]),
          held_handle: newest.handle,
          held_offset: newest.payload_offset,
          held_seq: newest.seq,
          held_length: newest.length
      };

  // ---------------------------------------------------------------------------
  // Deliveries
  // ---------------------------------------------------------------------------

  // The first frame of the list leaves when it was dropped, when the run
  // ends or a read error cuts it, when the list holds more than BACK frames,
  // or when no later frame can reach it, since those start at or above the
  // newest frame's start
  logic flush;

  assign flush = arrived.last || arrived.error;

  function automatic logic leaves(logic valid, logic drop, listed_t frame, logic [1:0] count,
                                  logic flush_all, logic [SEQ_W-1:0] newest_seq);
    return valid && (drop || flush_all || count > 2'(BACK) ||
                     $signed(end_of(frame) - newest_seq) <= 0);
  endfunction

  logic       [      1:0] count;
  logic                   head_leaves;
  logic                   next_leaves;
  action_e                action;
  // The delivered frame's offset and rank are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  listed_t                frame;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   keep_action;
  logic                   hole;
  logic       [SEQ_W-1:0] frame_end;
  logic       [SEQ_W-1:0] behind;
  logic       [SEQ_W-1:0] lane_next;
  logic       [LEN_W-1:0] skip;
  logic                   emit;
  logic                   step_done;
  logic                   finishing;
  logic                   lost_wait;

  assign count = 2'(list_valid[0]) + 2'(list_valid[1]) + 2'(list_valid[2]);
  assign head_leaves = state == PAIR_ACT &&
      leaves(list_valid[0], list_drop[0], list[0], count, flush, newest.seq);
  assign next_leaves = leaves(list_valid[1], list_drop[1], list[1], count - 2'd1, flush,
                              newest.seq);

  assign frame = list[0];
  always_comb begin
    if (arrived_index == '0 && arrived.error) begin
      action = ACT_SKIP;
    end else if (list_drop[0]) begin
      action = ACT_DROP;
    end else begin
      action = ACT_KEEP;
    end
  end

  assign keep_action = action == ACT_KEEP;
  assign frame_end = frame.seq + span_of(frame.length, frame.fin);
  assign behind = lane - frame.seq;

  // A kept frame above the lane's point follows a dropped one, and the bytes
  // between are announced as a skipped range first
  assign hole = keep_action && $signed(frame.seq - lane) > 0;

  always_comb begin
    if (behind[SEQ_W-1]) begin
      skip = '0;
    end else if (behind >= span_of(frame.length, frame.fin)) begin
      skip = LEN_W'(span_of(frame.length, frame.fin));
    end else begin
      skip = LEN_W'(behind);
    end
  end

  always_comb begin
    lane_next = lane;
    if (head_leaves) begin
      if (hole) begin
        lane_next = frame.seq;
      end else if (action != ACT_DROP) begin
        lane_next = seq_max(lane, frame_end);
      end
    end
  end

  // A lost frame waits for room for its record
  assign lost_wait = action == ACT_SKIP && !lost_room;
  assign emit = head_leaves && !lost_wait;
  assign step_done = emit && !hole;
  assign finishing = (step_done && !next_leaves) || (state == PAIR_ACT && !head_leaves);

  assign deliver_busy = emit;
  assign delivered = emit && !hole;
  assign delivered_skip = action == ACT_SKIP;
  assign delivered_slot = arrived.slot;
  assign dropped = emit && action == ACT_DROP;

  // A lost frame's range and the lane's point, for its record
  assign lost = emit && action == ACT_SKIP;
  assign lost_slot = arrived.slot;
  assign lost_dir = frame.dir;
  assign lost_seq = frame.seq;
  assign lost_end = frame_end;
  assign lost_lane = lane;

  // A frame goes out with its payload length, which the lane puts in the
  // conflict alert of a dropped frame. Its FIN is not counted.
  always_comb begin
    dlv_valid = '0;
    dlv = walker_dlv;
    if (emit) begin
      dlv_valid[arrived.engine] = 1'b1;
      dlv.kind                  = (hole || action == ACT_SKIP) ? DLV_SKIP : DLV_FRAME;
      dlv.cell_index            = arrived.cell_index;
      dlv.dir                   = frame.dir;
      dlv.handle                = frame.handle;
      dlv.seq                   = hole ? lane : frame.seq;
      dlv.length                = hole ? frame.seq - lane : SEQ_W'(frame.length);
      dlv.skip                  = keep_action && !hole ? skip : '0;
      dlv.drop                  = action == ACT_DROP;
      dlv.holding               = 1'b1;
    end else if (walker_wants) begin
      dlv_valid[walker_engine] = 1'b1;
    end
  end

  // The walker's point after the run counts a dropped last frame, so it is
  // set back to the lane's before the walker announces the next gap
  logic [SEQ_W-1:0] walker_after;

  assign walker_after = seq_max(arrived.point, arrived.seq + span_of(arrived.length, arrived.fin));
  assign fix_valid = finishing && arrived.last && lane_next != walker_after;
  assign fix_slot = arrived.slot;
  assign fix_dir = arrived.dir;
  assign fix_point = lane_next;

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= PAIR_IDLE;
      back_valid <= '0;
    end else begin
      case (state)
        PAIR_IDLE: begin
          if (head_valid) begin
            state <= PAIR_CHECK;
          end
        end
        PAIR_CHECK: begin
          state <= (compare_last || compare_before) ? PAIR_COMPARE : PAIR_ACT;
        end
        PAIR_COMPARE: begin
          if (compare_ready) begin
            state <= PAIR_WAIT;
          end
        end
        PAIR_WAIT: begin
          if (compare_done) begin
            state <= PAIR_CHECK;
          end
        end
        default: begin
          if (finishing) begin
            state <= PAIR_IDLE;
          end
        end
      endcase

      // The list goes back to the slot as it stands after the last delivery
      if (finishing) begin
        if (step_done) begin
          back_valid[arrived.slot] <= list_valid[2:1];
        end else begin
          back_valid[arrived.slot] <= list_valid[1:0];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop) begin
      arrived <= head;
      lane    <= head.first ? head.point : lane_point[head.slot];
      stage   <= 2'd0;
      // The frames kept back, then the frame that arrived
      list_drop <= '0;
      if (!back_valid[head.slot][0]) begin
        list[0]       <= listed(head);
        list_valid    <= 3'b001;
        arrived_index <= 2'd0;
        last_valid    <= 1'b0;
        last_index    <= 1'b0;
        before_valid  <= 1'b0;
      end else if (!back_valid[head.slot][1]) begin
        list[0]       <= back[head.slot][0];
        list[1]       <= listed(head);
        list_valid    <= 3'b011;
        arrived_index <= 2'd1;
        last_valid    <= 1'b1;
        last_index    <= 1'b0;
        before_valid  <= 1'b0;
      end else begin
        list[0]       <= back[head.slot][0];
        list[1]       <= back[head.slot][1];
        list[2]       <= listed(head);
        list_valid    <= 3'b111;
        list_drop[1]  <= back_drop[head.slot];
        arrived_index <= 2'd2;
        last_valid    <= 1'b1;
        last_index    <= !back_drop[head.slot];
        before_valid  <= !back_drop[head.slot];
      end
    end

    if (state == PAIR_CHECK) begin
      if (compare_last) begin
        target <= {1'b0, last_index};
        stage  <= 2'd1;
      end else begin
        target <= 2'd0;
        stage  <= 2'd2;
      end
    end

    // Of two frames that differ, the one of higher rank arrived later
    if (state == PAIR_WAIT && compare_done && compare_differs) begin
      if (newest.rank >= list_padded[target].rank) begin
        list_drop[arrived_index] <= 1'b1;
      end else begin
        list_drop[target] <= 1'b1;
      end
    end

    if (state == PAIR_ACT) begin
      lane <= lane_next;
      if (step_done) begin
        list[0]       <= list[1];
        list[1]       <= list[2];
        list_valid    <= {1'b0, list_valid[2:1]};
        list_drop     <= {1'b0, list_drop[2:1]};
        arrived_index <= arrived_index - 2'(arrived_index != '0);
      end
      if (finishing) begin
        lane_point[arrived.slot] <= lane_next;
        if (step_done) begin
          back[arrived.slot]      <= {list[2], list[1]};
          back_drop[arrived.slot] <= list_drop[2];
        end else begin
          back[arrived.slot]      <= {list[1], list[0]};
          back_drop[arrived.slot] <= list_drop[1];
        end
      end
    end
  end

endmodule
