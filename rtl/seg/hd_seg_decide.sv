// =============================================================================
// hd_seg_decide.sv: holder pipeline decision, S3
// =============================================================================

// S3 decides each op from the comparisons of S2: the outcome of a hold and
// the run it makes, the runs an advance takes or compares, and the drain of
// an eviction or release. Its results are registered for S4.
module hd_seg_decide
  import hd_pkg::*;
  import hd_seg_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // Ops from S2
    input  logic                        judge_valid,
    input  seg_judge_t                  judge,
    // Chunk level for the share check
    input  logic         [   CHUNK_W:0] free_count,
    input  logic         [   CHUNK_W:0] promised,
    // A place for one more hold in the walk queue
    input  logic                        walk_room,
    // The op in S3, for the hazard check
    output logic                        s3_valid,
    output logic         [HOLDER_W-1:0] s3_holder,
    output logic                        s3_holder_valid,
    // Decided op, to S4
    output logic                        decided_valid,
    output seg_decided_t                decided
);

  localparam logic [SEQ_W-1:0] HELD_LIMIT = SEQ_W'(MAX_HELD_BYTES);
  localparam logic [FRAMES_W-1:0] FRAMES_MAX = '1;
  localparam logic [CHUNK_W:0] FRAME_SLACK = (CHUNK_W + 1)'(FRAME_CHUNKS_MAX);

  function automatic logic [FRAMES_W-1:0] frames_add(logic [FRAMES_W:0] sum);
    return sum[FRAMES_W] ? FRAMES_MAX : sum[FRAMES_W-1:0];
  endfunction

  seg_judge_t s3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= judge_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (judge_valid) begin
      s3 <= judge;
    end
  end

  // ---------------------------------------------------------------------------
  // S3: decision
  // ---------------------------------------------------------------------------

  logic            [            RUN_W:0] touch_count;
  logic            [            RUN_W:0] run_count;
  logic            [            RUN_W:0] earlier_count;
  logic            [            RUN_W:0] ready_count;
  logic            [          RUN_W-1:0] touch_first;
  // The touch count already tells whether a run was touched
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  touch_found;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [          RUN_W-1:0] ready_first;
  logic                                  ready_found;
  logic            [          RUN_W-1:0] touch_next;
  logic                                  fresh;
  hd_hold_status_e                       status;
  seg_mode_e                             mode;
  logic                                  share_short;
  seg_run_t                              joined;
  logic                                  link_valid;
  logic            [        CHUNK_W-1:0] link_from;
  logic                                  link_target_valid;
  logic            [        CHUNK_W-1:0] link_target;
  logic                                  starts_inside;
  logic                                  needs_walk;
  logic                                  record_next_valid;
  logic            [        CHUNK_W-1:0] record_next;
  logic            [HOLDER_CHUNKS_W-1:0] taken_chunks;
  logic                                  drain_valid;
  logic                                  drain_deliver;

  always_comb begin
    touch_count   = '0;
    run_count     = '0;
    earlier_count = '0;
    ready_count   = '0;
    taken_chunks  = '0;
    for (int run = 0; run < RUNS; run++) begin
      touch_count   = touch_count + (RUN_W + 1)'(s3.touch[run]);
      run_count     = run_count + (RUN_W + 1)'(s3.valid_run[run]);
      earlier_count = earlier_count + (RUN_W + 1)'(s3.earlier[run]);
      ready_count   = ready_count + (RUN_W + 1)'(s3.ready[run]);
      if (s3.ready[run]) begin
        taken_chunks = taken_chunks + s3.entry.runs[run].chunks;
      end
    end
  end

  hd_prio_enc #(
      .N(RUNS)
  ) u_touch (
      .request(s3.touch),
      .index  (touch_first),
      .found  (touch_found)
  );

  hd_prio_enc #(
      .N(RUNS)
  ) u_ready (
      .request(s3.ready),
      .index  (ready_first),
      .found  (ready_found)
  );

  assign touch_next = touch_first + 1'b1;

  // Joined run lengths and sums for every touched run that could come first,
  // formed before the select by the first touched run, because the select
  // and the subtraction in series missed the clock
  logic [RUNS-1:0][      RUN_LEN_W-1:0] join_length;
  logic [RUNS-1:0][   RUN_OFFSET_W-1:0] join_last;
  logic [RUNS-1:0][      RUN_LEN_W-1:0] front_length;
  logic [RUNS-1:0][   RUN_OFFSET_W-1:0] front_last;
  logic [RUNS-1:0][      RUN_LEN_W-1:0] back_length;
  logic [RUNS-1:0][   RUN_OFFSET_W-1:0] back_last;
  logic [RUNS-1:0][HOLDER_CHUNKS_W-1:0] join_chunks;
  logic [RUNS-1:0][HOLDER_CHUNKS_W-1:0] single_chunks;
  logic [RUNS-1:0][       FRAMES_W-1:0] join_frames;
  logic [RUNS-1:0][       FRAMES_W-1:0] single_frames;

  always_comb begin
    for (int run = 0; run < RUNS; run++) begin
      join_length[run] = RUN_LEN_W'(s3.reach[(run+1)%RUNS] - s3.run_start[run]);
      join_last[run] = RUN_OFFSET_W'(s3.run_last[(run+1)%RUNS] - s3.run_start[run]);
      front_length[run] = RUN_LEN_W'(s3.reach[run] - s3.start);
      front_last[run] = RUN_OFFSET_W'(s3.run_last[run] - s3.start);
      back_length[run] = RUN_LEN_W'(s3.reach[run] - s3.run_start[run]);
      back_last[run] = RUN_OFFSET_W'(s3.start - s3.run_start[run]);
      join_chunks[run] = s3.entry.runs[run].chunks + s3.entry.runs[(run+1)%RUNS].chunks +
          HOLDER_CHUNKS_W'(s3.frame_chunks);
      single_chunks[run] = s3.entry.runs[run].chunks + HOLDER_CHUNKS_W'(s3.frame_chunks);
      join_frames[run] = frames_add((FRAMES_W + 1)'(s3.entry.runs[run].frames) +
          (FRAMES_W + 1)'(s3.entry.runs[(run+1)%RUNS].frames) + 1'b1);
      single_frames[run] = frames_add((FRAMES_W + 1)'(s3.entry.runs[run].frames) + 1'b1);
    end
  end

  assign fresh = !s3.op.holder_valid || !s3.owned;
  // A hold taken without copy and move room is refused here. The room left
  // a place for every op in flight, so the queues are not checked again.
  assign share_short = s3.op.queues_full || free_count < (CHUNK_W + 1)'(promised) +
      (CHUNK_W + 1)'(s3.frame_chunks) + FRAME_SLACK;

  // A hold that starts inside a run, after its first frame's start and
  // before its last frame's start, goes after the last frame that starts at
  // or below it. Only a run of two frames names that frame in the entry, so
  // a longer run, or a first run of two touched, is walked to find it.
  assign starts_inside = !s3.front[touch_first] && !s3.back[touch_first];
  assign needs_walk = starts_inside && !s3.op.walked && (touch_count == (RUN_W + 1)'(2) ||
      (touch_count == (RUN_W + 1)'(1) && !s3.two_frames[touch_first]));

  always_comb begin
    status            = HOLD_HELD;
    mode              = MODE_NONE;
    joined            = '0;
    link_valid        = 1'b0;
    link_from         = '0;
    link_target_valid = 1'b0;
    link_target       = '0;
    record_next_valid = 1'b0;
    record_next       = '0;
    drain_valid       = 1'b0;
    drain_deliver     = 1'b0;

    case (s3.op.op)
      OP_HOLD: begin
        if (touch_count > (RUN_W + 1)'(2)) begin
          status = HOLD_UNCHECKED;
        end else if (touch_count == (RUN_W + 1)'(1) && s3.crowded[touch_first]) begin
          status = HOLD_UNCHECKED;
        end else if (touch_count == (RUN_W + 1)'(2) &&
                     (s3.crowded[touch_first] || s3.crowded[touch_next])) begin
          status = HOLD_UNCHECKED;
        end else if (touch_count == '0 && run_count == (RUN_W + 1)'(RUNS)) begin
          status = HOLD_HOLES;
        end else if (s3.held + s3.span > HELD_LIMIT) begin
          status = HOLD_BYTES;
        end else if (share_short || (needs_walk && !walk_room)) begin
          status = HOLD_SHARE;
        end

        // The new frame's fields that do not need its chunk; S4 adds it
        if (touch_count == '0) begin
          mode = MODE_NEW;
          joined.dir = s3.op.dir;
          joined.start = s3.op.seq;
          joined.length = RUN_LEN_W'(s3.span);
          joined.frames = FRAMES_W'(1);
          joined.chunks = HOLDER_CHUNKS_W'(s3.frame_chunks);
        end else if (needs_walk) begin
          // The walk starts at the run's first frame and links the two runs
          // before the hold comes back
          mode = (status == HOLD_HELD) ? MODE_WALK : MODE_NONE;
          joined = s3.entry.runs[touch_first];
          link_valid = touch_count == (RUN_W + 1)'(2);
          link_from = s3.entry.runs[touch_first].last;
          link_target_valid = 1'b1;
          link_target = s3.entry.runs[touch_next].first;
        end else if (touch_count == (RUN_W + 1)'(2)) begin
          mode = s3.front[touch_first] ? MODE_SPAN : MODE_JOIN;
          joined = s3.entry.runs[touch_first];
          joined.length = join_length[touch_first];
          joined.last_offset = join_last[touch_first];
          joined.last = s3.entry.runs[touch_next].last;
          joined.frames = join_frames[touch_first];
          joined.chunks = join_chunks[touch_first];
          link_valid = 1'b1;
          link_from = s3.entry.runs[touch_first].last;
          record_next_valid = 1'b1;
          record_next = s3.entry.runs[touch_next].first;
          if (s3.front[touch_first]) begin
            // In front of the first run: the new frame leads to its first
            // frame, and its last frame to the second run
            joined.start = s3.op.seq;
            joined.length = front_length[touch_next];
            joined.last_offset = front_last[touch_next];
            link_target_valid = 1'b1;
            link_target = s3.entry.runs[touch_next].first;
            record_next = s3.entry.runs[touch_first].first;
          end else if (starts_inside) begin
            link_from   = s3.op.walk_after;
            record_next = s3.op.walk_before;
          end
        end else if (s3.front[touch_first]) begin
          mode = MODE_FRONT;
          joined = s3.entry.runs[touch_first];
          joined.start = s3.op.seq;
          joined.length = front_length[touch_first];
          joined.last_offset = front_last[touch_first];
          joined.frames = single_frames[touch_first];
          joined.chunks = single_chunks[touch_first];
          record_next_valid = 1'b1;
          record_next = s3.entry.runs[touch_first].first;
        end else if (s3.back[touch_first]) begin
          mode = MODE_BACK;
          joined = s3.entry.runs[touch_first];
          joined.length = back_length[touch_first];
          joined.last_offset = back_last[touch_first];
          joined.frames = single_frames[touch_first];
          joined.chunks = single_chunks[touch_first];
          link_valid = 1'b1;
          link_from = s3.entry.runs[touch_first].last;
        end else begin
          // Between a run's two frames, or after the frame a walk found, so
          // the run stays in start order and each pair of neighbours is
          // compared
          mode = MODE_INSIDE;
          joined = s3.entry.runs[touch_first];
          joined.length = back_length[touch_first];
          joined.frames = single_frames[touch_first];
          joined.chunks = single_chunks[touch_first];
          link_valid = 1'b1;
          link_from = s3.op.walked ? s3.op.walk_after : s3.entry.runs[touch_first].first;
          record_next_valid = 1'b1;
          record_next = s3.op.walked ? s3.op.walk_before : s3.entry.runs[touch_first].last;
        end
      end
      OP_ADVANCE: begin
        // Overlapped runs are compared first, and taken only on a resume
        if (s3.owned && ready_found) begin
          mode = (s3.overlap != '0) ? MODE_COMPARE : MODE_TAKE;
        end
      end
      OP_RESUME: begin
        mode = (s3.owned && ready_found) ? MODE_TAKE : MODE_NONE;
      end
      OP_REFUSE: begin
        mode = MODE_NONE;
      end
      OP_MARK: begin
        mode = (s3.entry.valid && !s3.entry.evicting) ? MODE_MARK : MODE_NONE;
      end
      OP_SLOT: begin
        // S4 writes the slot alone
        mode = MODE_NONE;
      end
      default: begin
        // Eviction, release and clean-up drain the whole entry
        drain_valid = s3.owned && (s3.op.op != OP_CLEANUP || s3.entry.evicting) &&
            (s3.op.op != OP_EVICT || s3.entry.evicting);
        drain_deliver = (s3.op.op == OP_RELEASE) || (s3.op.op == OP_EVICT && s3.op.claimed);
        mode = drain_valid ? MODE_DRAIN : MODE_NONE;
      end
    endcase
  end

  // Entry after the op, except for the joined run and the new frame's chunk.
  // S4 places the joined run, because its lengths come out of subtractors
  // too late for the placement mux in S3.
  seg_run_t [RUNS-1:0] shifted_runs;
  seg_run_t [RUNS-1:0] taken_runs;

  always_comb begin
    shifted_runs = s3.entry.runs;
    taken_runs   = '0;
    case (mode)
      MODE_NEW: begin
        for (int run = 0; run < RUNS; run++) begin
          if (run > 32'(earlier_count)) begin
            shifted_runs[run] = s3.entry.runs[run-1];
          end
        end
      end
      MODE_JOIN, MODE_SPAN: begin
        for (int run = 0; run < RUNS; run++) begin
          if (run > 32'(touch_first)) begin
            shifted_runs[run] = (run + 1 < RUNS) ? s3.entry.runs[(run+1)%RUNS] : '0;
          end
        end
      end
      MODE_TAKE: begin
        for (int run = 0; run < RUNS; run++) begin
          if (run >= 32'(ready_first)) begin
            shifted_runs[run] = (run + 32'(ready_count) < RUNS) ?
                s3.entry.runs[(run+32'(ready_count))%RUNS] : '0;
          end
          if (run < 32'(ready_count)) begin
            taken_runs[run] = s3.entry.runs[(run+32'(ready_first))%RUNS];
          end
        end
      end
      MODE_COMPARE: begin
        for (int run = 0; run < RUNS; run++) begin
          if (run < 32'(ready_count)) begin
            taken_runs[run] = s3.entry.runs[(run+32'(ready_first))%RUNS];
          end
        end
      end
      MODE_DRAIN: begin
        shifted_runs = '0;
        taken_runs   = s3.entry.runs;
      end
      default: begin
      end
    endcase
  end

  // Skipped ranges of a drain, for its event
  hd_skip_range_t [RUNS-1:0] skipped;

  always_comb begin
    for (int run = 0; run < RUNS; run++) begin
      skipped[run].valid = s3.valid_run[run] && s3.gap_length[run] != '0;
      skipped[run].dir = s3.entry.runs[run].dir;
      skipped[run].spare = '0;
      skipped[run].length = (s3.gap_length[run] > SEQ_W'(24'hFFFFFF)) ? 24'hFFFFFF :
          s3.gap_length[run][23:0];
      skipped[run].start_seq = s3.entry.runs[run].start - s3.gap_length[run];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decided_valid <= 1'b0;
    end else begin
      decided_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      decided.op                <= s3.op;
      decided.entry             <= s3.entry;
      decided.mode              <= mode;
      decided.status            <= status;
      decided.fresh             <= fresh;
      decided.owned             <= s3.owned;
      decided.runs              <= shifted_runs;
      decided.joined            <= joined;
      decided.taken             <= taken_runs;
      decided.new_index         <= (mode == MODE_NEW) ? RUN_W'(earlier_count) : touch_first;
      decided.link_valid        <= link_valid;
      decided.link_from         <= link_from;
      decided.link_target_valid <= link_target_valid;
      decided.link_target       <= link_target;
      decided.record_next_valid <= record_next_valid;
      decided.record_next       <= record_next;
      decided.frame_chunks      <= s3.frame_chunks;
      decided.chunks            <= s3.chunks;
      decided.taken_chunks      <= (mode == MODE_DRAIN) ? s3.chunks : taken_chunks;
      decided.holding           <= (mode == MODE_TAKE) ? (run_count != ready_count) : s3.owned;
      decided.deliver           <= drain_deliver;
      decided.skipped           <= skipped;
    end
  end

  assign s3_holder       = s3.op.holder;
  assign s3_holder_valid = s3.op.holder_valid;

endmodule
