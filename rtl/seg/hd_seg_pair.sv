// =============================================================================
// hd_seg_pair.sv: held frame pairs and deliveries to the lanes
// =============================================================================

// Each read-back slot parks one written frame until the next frame of its
// run is in the frame store too. When the two overlap, their common bytes
// are compared first, and on a difference the later-arrived frame is
// delivered with its drop bit and the other stays parked for the frame after.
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

  typedef enum logic [2:0] {
    ACT_NONE   = 3'd0,
    ACT_KEEP_P = 3'd1,
    ACT_KEEP_E = 3'd2,
    ACT_DROP_P = 3'd3,
    ACT_DROP_E = 3'd4,
    ACT_SKIP_E = 3'd5,
    ACT_PARK_P = 3'd6,
    ACT_PARK_E = 3'd7
  } action_e;

  typedef enum logic [2:0] {
    PAIR_IDLE    = 3'd0,
    PAIR_DECIDE  = 3'd1,
    PAIR_COMPARE = 3'd2,
    PAIR_WAIT    = 3'd3,
    PAIR_ACT     = 3'd4
  } pair_state_e;

  function automatic logic [SEQ_W-1:0] span_of(logic [LEN_W-1:0] length, logic fin);
    return SEQ_W'(length) + SEQ_W'(fin);
  endfunction

  function automatic logic [SEQ_W-1:0] seq_max(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b);
    return ($signed(a - b) > 0) ? a : b;
  endfunction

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
  // Parked frames and lane scan points, one per slot
  // ---------------------------------------------------------------------------

  logic        [SLOT_ROWS-1:0]            parked_valid;
  seg_pair_t   [SLOT_ROWS-1:0]            parked;
  logic        [SLOT_ROWS-1:0][SEQ_W-1:0] lane_point;

  pair_state_e                            state;
  seg_pair_t                              held;
  seg_pair_t                              arrived;
  logic                                   held_valid;
  logic        [    SEQ_W-1:0]            lane;
  action_e     [          1:0]            plan;

  assign head_pop = state == PAIR_IDLE && head_valid;

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------

  logic overlap;
  logic arrived_later;

  assign overlap = held_valid && !arrived.error && arrived.length != '0 && held.length != '0 &&
      $signed(
      arrived.seq - (held.seq + SEQ_W'(held.length))
  ) < 0;

  // Arrival times are 40 bits of nanoseconds, compared by signed difference
  assign arrived_later = $signed(arrived.arrival - held.arrival) >= 0;

  assign compare_valid = state == PAIR_COMPARE;
  assign compare_job = '{
          keep: 1'b1,
          slot: arrived.slot,
          segment_handle: held.handle,
          segment_offset: held.payload_offset,
          segment_seq: held.seq,
          segment_end: held.seq + SEQ_W'(held.length),
          held_handle: arrived.handle,
          held_offset: arrived.payload_offset,
          held_seq: arrived.seq,
          held_length: arrived.length
      };

  // ---------------------------------------------------------------------------
  // Actions
  // ---------------------------------------------------------------------------

  action_e               action;
  seg_pair_t             frame;
  logic                  keep_action;
  logic                  hole;
  logic      [SEQ_W-1:0] frame_end;
  logic      [SEQ_W-1:0] behind;
  logic      [SEQ_W-1:0] lane_next;
  logic      [LEN_W-1:0] skip;
  logic                  emit;
  logic                  step_done;
  logic                  finishing;

  assign action = plan[0];
  assign frame = (action inside {ACT_KEEP_P, ACT_DROP_P, ACT_PARK_P}) ? held : arrived;
  assign keep_action = action inside {ACT_KEEP_P, ACT_KEEP_E};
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
    if (hole) begin
      lane_next = frame.seq;
    end else if (action inside {ACT_KEEP_P, ACT_KEEP_E, ACT_SKIP_E}) begin
      lane_next = seq_max(lane, frame_end);
    end
  end

  // A lost frame waits for room for its record
  logic lost_wait;

  assign lost_wait = action == ACT_SKIP_E && !lost_room;
  assign emit = state == PAIR_ACT && !lost_wait && (action inside {ACT_KEEP_P, ACT_KEEP_E,
                                                                  ACT_DROP_P, ACT_DROP_E,
                                                                  ACT_SKIP_E});
  assign step_done = state == PAIR_ACT && !hole && !lost_wait;
  assign finishing = step_done && plan[1] == ACT_NONE;

  assign deliver_busy = emit;
  assign delivered = emit && !hole;
  assign delivered_skip = action == ACT_SKIP_E;
  assign delivered_slot = arrived.slot;
  assign dropped = emit && (action inside {ACT_DROP_P, ACT_DROP_E});

  // A lost frame's range and the lane's point, for its record
  assign lost = emit && action == ACT_SKIP_E;
  assign lost_slot = arrived.slot;
  assign lost_dir = frame.dir;
  assign lost_seq = frame.seq;
  assign lost_end = frame_end;
  assign lost_lane = lane;

  always_comb begin
    dlv_valid = '0;
    dlv = walker_dlv;
    if (emit) begin
      dlv_valid[arrived.engine] = 1'b1;
      dlv.kind                  = (hole || action == ACT_SKIP_E) ? DLV_SKIP : DLV_FRAME;
      dlv.cell_index            = arrived.cell_index;
      dlv.dir                   = frame.dir;
      dlv.handle                = frame.handle;
      dlv.seq                   = hole ? lane : frame.seq;
      dlv.length                = hole ? frame.seq - lane : span_of(frame.length, frame.fin);
      dlv.skip                  = keep_action && !hole ? skip : '0;
      dlv.drop                  = action inside {ACT_DROP_P, ACT_DROP_E};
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
      state        <= PAIR_IDLE;
      parked_valid <= '0;
    end else begin
      case (state)
        PAIR_IDLE: begin
          if (head_valid) begin
            state <= PAIR_DECIDE;
          end
        end
        PAIR_DECIDE: begin
          state <= overlap ? PAIR_COMPARE : PAIR_ACT;
        end
        PAIR_COMPARE: begin
          if (compare_ready) begin
            state <= PAIR_WAIT;
          end
        end
        PAIR_WAIT: begin
          if (compare_done) begin
            state <= PAIR_ACT;
          end
        end
        default: begin
          if (finishing) begin
            state <= PAIR_IDLE;
          end
        end
      endcase

      // The parked frame moves to the working registers with its successor
      if (head_pop) begin
        parked_valid[head.slot] <= 1'b0;
      end
      if (state == PAIR_ACT && (action == ACT_PARK_P || action == ACT_PARK_E)) begin
        parked_valid[arrived.slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop) begin
      arrived    <= head;
      held       <= parked[head.slot];
      held_valid <= parked_valid[head.slot];
      lane       <= head.first ? head.point : lane_point[head.slot];
    end

    if (state == PAIR_DECIDE && !overlap) begin
      plan[0] <= held_valid ? ACT_KEEP_P : ACT_NONE;
      plan[1] <= arrived.error ? ACT_SKIP_E : (arrived.last ? ACT_KEEP_E : ACT_PARK_E);
    end

    if (state == PAIR_WAIT && compare_done) begin
      if (!compare_differs) begin
        plan[0] <= ACT_KEEP_P;
        plan[1] <= arrived.last ? ACT_KEEP_E : ACT_PARK_E;
      end else if (arrived_later) begin
        plan[0] <= ACT_DROP_E;
        plan[1] <= arrived.last ? ACT_KEEP_P : ACT_PARK_P;
      end else begin
        plan[0] <= ACT_DROP_P;
        plan[1] <= arrived.last ? ACT_KEEP_E : ACT_PARK_E;
      end
    end

    if (state == PAIR_ACT) begin
      lane <= lane_next;
      if (step_done) begin
        plan[0] <= plan[1];
        plan[1] <= ACT_NONE;
      end
      if (action == ACT_PARK_P || action == ACT_PARK_E) begin
        parked[arrived.slot] <= frame;
      end
      if (finishing) begin
        lane_point[arrived.slot] <= lane_next;
      end
    end
  end

endmodule
