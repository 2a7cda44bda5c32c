// =============================================================================
// hd_seg_commit.sv: holder pipeline decision and entry write
// =============================================================================

// S3 decides each op from the comparisons of S2, and S4 takes the new
// frame's first chunk and a holder, writes the entry and raises every
// output of the op in the same cycle.
module hd_seg_commit
  import hd_pkg::*;
  import hd_seg_pkg::*;
#(
    parameter int HOLDER_BITS = HOLDER_W
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic             [         TIME_W-1:0]               time_ns,
    // Ops from S2
    input  logic                                                 judge_valid,
    input  seg_judge_t                                           judge,
    output logic             [                1:0]               late_valid,
    output logic             [                1:0][HOLDER_W-1:0] late_holder,
    output logic             [                1:0]               late_holder_valid,
    output logic                                                 compare_room,
    // Holder RAM write
    output logic                                                 table_write,
    output logic             [    HOLDER_BITS-1:0]               table_write_address,
    output seg_holder_t                                          table_write_data,
    // Responses
    output logic             [        ENGINES-1:0]               hold_rsp_valid,
    output hd_hold_rsp_t                                         hold_rsp,
    output logic             [        ENGINES-1:0]               flow_rsp_valid,
    output hd_seg_flow_rsp_t                                     flow_rsp,
    // First chunk of a held frame
    input  logic                                                 alloc_valid,
    input  logic             [        CHUNK_W-1:0]               alloc_chunk,
    output logic                                                 alloc_take,
    input  logic             [          CHUNK_W:0]               free_count,
    input  logic                                                 copy_take,
    // Outputs
    output logic                                                 copy_valid,
    output seg_copy_t                                            copy_job,
    output logic                                                 move_valid,
    output seg_move_t                                            move,
    output logic                                                 read_valid,
    output seg_read_t                                            read_job,
    output logic                                                 record_write,
    output logic             [        CHUNK_W-1:0]               record_chunk,
    output seg_frame_t                                           record,
    output logic                                                 next_write,
    output logic             [        CHUNK_W-1:0]               next_chunk,
    output logic             [        CHUNK_W-1:0]               next_frame,
    output logic                                                 event_valid,
    output hd_event_t                                            event_rec,
    output logic                                                 mark_done,
    output logic                                                 mark_ok,
    output logic             [        EVICT_W-1:0]               mark_tag,
    output logic                                                 mark_slot_valid,
    output logic             [         SLOT_W-1:0]               mark_slot,
    output logic             [      FLOW_ID_W-1:0]               mark_flow_id,
    output logic             [HOLDER_CHUNKS_W-1:0]               mark_chunks,
    output logic                                                 evict_done,
    output logic             [        EVICT_W-1:0]               evict_done_tag,
    output logic                                                 holders_full,
    output hd_seg_stat_t                                         stats
);

  localparam int HOLDER_COUNT = 1 << HOLDER_BITS;
  localparam logic [SEQ_W-1:0] HELD_LIMIT = SEQ_W'(MAX_HELD_BYTES);
  localparam logic [FRAMES_W-1:0] FRAMES_MAX = '1;
  localparam logic [CHUNK_W:0] FRAME_SLACK = (CHUNK_W + 1)'(FRAME_CHUNKS_MAX);
  // Compares waiting for their outcome, with room for the ops in flight
  localparam int COMPARE_ROOM = COMPARE_QUEUE - 7;
  localparam int COMPARE_COUNT_W = $clog2(COMPARE_QUEUE + 1);

  function automatic logic [FRAMES_W-1:0] frames_add(logic [FRAMES_W:0] sum);
    return sum[FRAMES_W] ? FRAMES_MAX : sum[FRAMES_W-1:0];
  endfunction

  logic                             s3_valid;
  seg_judge_t                       s3;
  logic       [COMPARE_COUNT_W-1:0] compares;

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

  typedef enum logic [3:0] {
    MODE_NONE    = 4'd0,
    MODE_NEW     = 4'd1,
    MODE_FRONT   = 4'd2,
    MODE_BACK    = 4'd3,
    MODE_JOIN    = 4'd4,
    MODE_TAKE    = 4'd5,
    MODE_DRAIN   = 4'd6,
    MODE_MARK    = 4'd7,
    MODE_COMPARE = 4'd8
  } mode_e;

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
  mode_e                                 mode;
  logic                                  share_short;
  seg_run_t                              joined;
  logic                                  link_valid;
  logic            [        CHUNK_W-1:0] link_from;
  logic                                  record_next_valid;
  logic            [        CHUNK_W-1:0] record_next;
  logic            [HOLDER_CHUNKS_W-1:0] taken_chunks;
  logic                                  drain_valid;
  logic                                  drain_deliver;
  logic            [          CHUNK_W:0] promised;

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
  logic [RUNS-1:0][      RUN_LEN_W-1:0] join_last;
  logic [RUNS-1:0][      RUN_LEN_W-1:0] front_length;
  logic [RUNS-1:0][      RUN_LEN_W-1:0] front_last;
  logic [RUNS-1:0][      RUN_LEN_W-1:0] back_length;
  logic [RUNS-1:0][      RUN_LEN_W-1:0] back_last;
  logic [RUNS-1:0][HOLDER_CHUNKS_W-1:0] join_chunks;
  logic [RUNS-1:0][HOLDER_CHUNKS_W-1:0] single_chunks;
  logic [RUNS-1:0][       FRAMES_W-1:0] join_frames;
  logic [RUNS-1:0][       FRAMES_W-1:0] single_frames;

  always_comb begin
    for (int run = 0; run < RUNS; run++) begin
      join_length[run] = RUN_LEN_W'(s3.reach[(run+1)%RUNS] - s3.run_start[run]);
      join_last[run] = RUN_LEN_W'(s3.run_last[(run+1)%RUNS] - s3.run_start[run]);
      front_length[run] = RUN_LEN_W'(s3.reach[run] - s3.start);
      front_last[run] = RUN_LEN_W'(s3.run_last[run] - s3.start);
      back_length[run] = RUN_LEN_W'(s3.reach[run] - s3.run_start[run]);
      back_last[run] = RUN_LEN_W'(s3.start - s3.run_start[run]);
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

  always_comb begin
    status            = HOLD_HELD;
    mode              = MODE_NONE;
    joined            = '0;
    link_valid        = 1'b0;
    link_from         = '0;
    record_next_valid = 1'b0;
    record_next       = '0;
    drain_valid       = 1'b0;
    drain_deliver     = 1'b0;

    case (s3.op.op)
      OP_HOLD: begin
        if (touch_count > (RUN_W + 1)'(2)) begin
          status = HOLD_UNCHECKED;
        end else if (touch_count == (RUN_W + 1)'(1) &&
                     ((!s3.front[touch_first] && !s3.back[touch_first]) ||
                      s3.crowded[touch_first])) begin
          status = HOLD_UNCHECKED;
        end else if (touch_count == (RUN_W + 1)'(2) &&
                     (!s3.back[touch_first] || !s3.front[touch_next] ||
                      s3.crowded[touch_first] || s3.crowded[touch_next])) begin
          status = HOLD_UNCHECKED;
        end else if (touch_count == '0 && run_count == (RUN_W + 1)'(RUNS)) begin
          status = HOLD_HOLES;
        end else if (s3.held + s3.span > HELD_LIMIT) begin
          status = HOLD_BYTES;
        end else if (share_short) begin
          status = HOLD_SHARE;
        end

        // The new frame's fields that do not need its chunk; S4 adds it
        if (touch_count == '0) begin
          mode = MODE_NEW;
          joined.valid = 1'b1;
          joined.dir = s3.op.dir;
          joined.start = s3.op.seq;
          joined.length = RUN_LEN_W'(s3.span);
          joined.frames = FRAMES_W'(1);
          joined.chunks = HOLDER_CHUNKS_W'(s3.frame_chunks);
        end else if (touch_count == (RUN_W + 1)'(2)) begin
          mode = MODE_JOIN;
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
        end else begin
          mode = MODE_BACK;
          joined = s3.entry.runs[touch_first];
          joined.length = back_length[touch_first];
          joined.last_offset = back_last[touch_first];
          joined.frames = single_frames[touch_first];
          joined.chunks = single_chunks[touch_first];
          link_valid = 1'b1;
          link_from = s3.entry.runs[touch_first].last;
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
      MODE_JOIN: begin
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

  logic                                  s4_valid;
  // The queue room flag of a hold is used in S3 alone
  /* verilator lint_off UNUSEDSIGNAL */
  seg_op_t                               s4_op;
  /* verilator lint_on UNUSEDSIGNAL */
  seg_holder_t                           s4_entry;
  mode_e                                 s4_mode;
  hd_hold_status_e                       s4_status;
  logic                                  s4_fresh;
  logic                                  s4_owned;
  seg_run_t        [           RUNS-1:0] s4_runs;
  seg_run_t                              s4_joined;
  seg_run_t        [           RUNS-1:0] s4_taken;
  logic            [          RUN_W-1:0] s4_new_index;
  logic                                  s4_link_valid;
  logic            [        CHUNK_W-1:0] s4_link_from;
  logic                                  s4_record_next_valid;
  logic            [        CHUNK_W-1:0] s4_record_next;
  logic            [ FRAME_CHUNKS_W-1:0] s4_frame_chunks;
  logic            [HOLDER_CHUNKS_W-1:0] s4_chunks;
  logic            [HOLDER_CHUNKS_W-1:0] s4_taken_chunks;
  logic                                  s4_holding;
  logic                                  s4_deliver;
  hd_skip_range_t  [           RUNS-1:0] s4_skipped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      s4_op                <= s3.op;
      s4_entry             <= s3.entry;
      s4_mode              <= mode;
      s4_status            <= status;
      s4_fresh             <= fresh;
      s4_owned             <= s3.owned;
      s4_runs              <= shifted_runs;
      s4_joined            <= joined;
      s4_taken             <= taken_runs;
      s4_new_index         <= (mode == MODE_NEW) ? RUN_W'(earlier_count) : touch_first;
      s4_link_valid        <= link_valid;
      s4_link_from         <= link_from;
      s4_record_next_valid <= record_next_valid;
      s4_record_next       <= record_next;
      s4_frame_chunks      <= s3.frame_chunks;
      s4_chunks            <= s3.chunks;
      s4_taken_chunks      <= (mode == MODE_DRAIN) ? s3.chunks : taken_chunks;
      s4_holding           <= (mode == MODE_TAKE) ? (run_count != ready_count) : s3.owned;
      s4_deliver           <= drain_deliver;
      s4_skipped           <= skipped;
    end
  end

  // ---------------------------------------------------------------------------
  // S4: holder and chunk, entry write and outputs
  // ---------------------------------------------------------------------------

  logic            [      HOLDER_BITS:0] fresh_next;
  logic                                  recycled_valid;
  logic            [       HOLDER_W-1:0] recycled;
  logic                                  recycled_take;
  // Read by the checker; the queue holds every holder
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  holder_free;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  holder_available;
  logic            [       HOLDER_W-1:0] new_holder;
  logic                                  release_holder;
  logic                                  is_hold;
  logic                                  held;
  hd_hold_status_e                       final_status;
  logic            [       HOLDER_W-1:0] target;
  seg_holder_t                           updated;
  logic            [HOLDER_CHUNKS_W-1:0] chunks_after;
  logic            [     COPY_SEQ_W-1:0] copy_issued;
  logic                                  in_class_before;
  logic                                  in_class_after;

  assign holder_available = (fresh_next < (HOLDER_BITS + 1)'(HOLDER_COUNT)) || recycled_valid;
  assign new_holder = (fresh_next < (HOLDER_BITS + 1)'(HOLDER_COUNT)) ? HOLDER_W'(fresh_next) :
      recycled;
  assign holders_full = !holder_available;
  assign is_hold = s4_valid && s4_op.op == OP_HOLD;

  always_comb begin
    final_status = s4_status;
    if (is_hold && s4_status == HOLD_HELD) begin
      if (s4_fresh && !holder_available) begin
        final_status = HOLD_TABLE;
      end else if (!alloc_valid) begin
        final_status = HOLD_SHARE;
      end
    end
  end

  assign held = is_hold && final_status == HOLD_HELD;
  assign alloc_take = held;
  // Same as held on a fresh holder past the fresh indices, but kept off the
  // status logic because the take feeds the queue's counter.
  assign recycled_take = is_hold && s4_status == HOLD_HELD && s4_fresh && recycled_valid &&
      alloc_valid && !(fresh_next < (HOLDER_BITS + 1)'(HOLDER_COUNT));
  assign target = (held && s4_fresh) ? new_holder : s4_op.holder;

  always_comb begin
    updated = s4_entry;
    updated.runs = s4_runs;
    if (held) begin
      if (s4_fresh) begin
        updated = '0;
        updated.valid = 1'b1;
        updated.runs[0] = s4_joined;
        updated.runs[0].first = alloc_chunk;
        updated.runs[0].last = alloc_chunk;
      end else begin
        updated.runs[s4_new_index] = s4_joined;
        if (s4_mode == MODE_NEW || s4_mode == MODE_FRONT) begin
          updated.runs[s4_new_index].first = alloc_chunk;
        end
        if (s4_mode == MODE_NEW || s4_mode == MODE_BACK) begin
          updated.runs[s4_new_index].last = alloc_chunk;
        end
      end
      updated.slot_valid = s4_op.slot_valid;
      updated.slot = s4_op.slot;
      updated.flow_id = s4_op.flow_id;
    end
    if (s4_mode == MODE_MARK) begin
      updated.evicting = 1'b1;
    end
    if (s4_mode == MODE_DRAIN || (s4_mode == MODE_TAKE && !s4_holding)) begin
      updated = '0;
    end
  end

  assign table_write = s4_valid && (held || s4_mode == MODE_TAKE || s4_mode == MODE_DRAIN ||
      s4_mode == MODE_MARK);
  assign table_write_address = target[HOLDER_BITS-1:0];
  assign table_write_data = updated;
  assign release_holder = s4_valid && (s4_mode == MODE_DRAIN ||
      (s4_mode == MODE_TAKE && !s4_holding));

  // Holders: fresh indices first, then the recycled ones
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_next <= '0;
    end else if (held && s4_fresh && fresh_next < (HOLDER_BITS + 1)'(HOLDER_COUNT)) begin
      fresh_next <= fresh_next + 1'b1;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo_ram #(
      .WIDTH(HOLDER_W),
      .DEPTH(HOLDER_COUNT)
  ) u_recycled (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (release_holder),
      .in_ready (holder_free),
      .in_data  (s4_op.holder),
      .out_valid(recycled_valid),
      .out_ready(recycled_take),
      .out_data (recycled),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Class of the holder before and after
  always_comb begin
    chunks_after = s4_chunks;
    if (held) begin
      chunks_after = (s4_fresh ? '0 : s4_chunks) + HOLDER_CHUNKS_W'(s4_frame_chunks);
    end else if (s4_mode == MODE_TAKE || s4_mode == MODE_DRAIN) begin
      chunks_after = s4_chunks - s4_taken_chunks;
    end
  end

  assign in_class_before = s4_owned && !s4_entry.evicting && !(held && s4_fresh);
  assign in_class_after = !updated.evicting && updated.valid;

  assign move_valid = s4_valid && (held || s4_mode == MODE_TAKE || s4_mode == MODE_DRAIN ||
      s4_mode == MODE_MARK) && ((in_class_before != in_class_after) ||
      (in_class_before && class_of(
      s4_chunks
  ) != class_of(
      chunks_after
  )));
  assign move = '{
          holder: target,
          old_valid: in_class_before,
          old_class: class_of(s4_chunks),
          new_valid: in_class_after,
          new_class: class_of(chunks_after)
      };

  // Frame record and links
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_issued <= '0;
    end else if (held) begin
      copy_issued <= copy_issued + 1'b1;
    end
  end

  assign record_write = held;
  assign record_chunk = alloc_chunk;
  assign record = '{
          next_valid: s4_record_next_valid,
          next: s4_record_next,
          seq: s4_op.seq,
          length: s4_op.length,
          fin: s4_op.fin,
          dir: s4_op.dir,
          frame_len: s4_op.frame_len,
          payload_offset: s4_op.payload_offset,
          tcp_flags: s4_op.tcp_flags,
          arrival: s4_op.timestamp[ARRIVAL_W-1:0],
          copy_seq: copy_issued
      };
  assign next_write = held && s4_link_valid;
  assign next_chunk = s4_link_from;
  assign next_frame = alloc_chunk;

  assign copy_valid = held;
  assign copy_job = '{first: alloc_chunk, handle: s4_op.handle, frame_len: s4_op.frame_len};

  // Chunks the queued copies will still take
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      promised <= '0;
    end else begin
      promised <= promised + (held ? (CHUNK_W + 1)'(s4_frame_chunks) - 1'b1 : '0) -
          (CHUNK_W + 1)'(copy_take);
    end
  end

  // Read-back job. A compare job carries the segment's start and end as
  // its points.
  logic                     is_compare;
  seg_read_run_t [RUNS-1:0] read_runs;

  assign is_compare = s4_mode == MODE_COMPARE;

  always_comb begin
    for (int run = 0; run < RUNS; run++) begin
      read_runs[run] = '{
          valid: s4_taken[run].valid,
          dir: s4_taken[run].dir,
          start: s4_taken[run].start,
          first: s4_taken[run].first,
          last: s4_taken[run].last
      };
    end
  end
  assign read_valid = s4_valid && (s4_mode == MODE_TAKE || s4_mode == MODE_DRAIN || is_compare);
  assign read_job = '{
          deliver: (s4_mode == MODE_TAKE) || (s4_deliver && !s4_op.detached) || is_compare,
          compare: is_compare,
          holding: (s4_mode == MODE_TAKE) && s4_holding,
          engine: s4_op.engine,
          cell_index: s4_op.cell_index,
          holder: s4_op.holder,
          flow_id: s4_op.flow_id,
          handle: s4_op.handle,
          payload_offset: s4_op.payload_offset,
          point0: (s4_mode == MODE_TAKE) ? s4_op.seq : s4_op.scan_point,
          point1: (s4_mode == MODE_TAKE || is_compare) ? s4_op.seq : s4_op.other_point,
          runs: read_runs
      };

  // Compares between their job and their resumed op
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compares <= '0;
      compare_room <= 1'b0;
    end else begin
      compares <= compares + COMPARE_COUNT_W'(s4_valid && is_compare) -
          COMPARE_COUNT_W'(s4_valid && (s4_op.op == OP_RESUME || s4_op.op == OP_REFUSE));
      compare_room <= 32'(compares) <= COMPARE_ROOM - 1;
    end
  end

  // Responses
  assign hold_rsp_valid = (is_hold ? {{(ENGINES - 1) {1'b0}}, 1'b1} << s4_op.engine : '0);
  assign hold_rsp = '{cell_index: s4_op.cell_index, status: final_status, holder: target};

  logic is_flow;
  assign is_flow = s4_valid && !is_compare && !s4_op.detached && (s4_op.op == OP_ADVANCE || s4_op.op == OP_EVICT ||
      s4_op.op == OP_RELEASE || s4_op.op == OP_RESUME || s4_op.op == OP_REFUSE);
  assign flow_rsp_valid = is_flow ? {{(ENGINES - 1) {1'b0}}, 1'b1} << s4_op.engine : '0;

  always_comb begin
    flow_rsp.cell_index = s4_op.cell_index;
    flow_rsp.scan_end = s4_op.seq;
    flow_rsp.status = SEGRSP_NONE;
    flow_rsp.holding = s4_owned;
    if (s4_mode == MODE_TAKE) begin
      flow_rsp.status  = SEGRSP_RUN;
      flow_rsp.holding = s4_holding;
    end else if (s4_op.op == OP_REFUSE) begin
      flow_rsp.status = SEGRSP_CONFLICT;
    end else if (s4_op.op == OP_EVICT || s4_op.op == OP_RELEASE) begin
      flow_rsp.status  = (s4_mode == MODE_DRAIN && s4_deliver) ? SEGRSP_RUN : SEGRSP_DONE;
      // An engine whose context names another holder than the victim keeps it
      flow_rsp.holding = s4_op.op == OP_EVICT && !s4_op.claimed;
    end
  end

  // Eviction event
  hd_evict_body_t body;
  always_comb begin
    body = '0;
    body.ranges = s4_skipped;
  end

  assign event_valid = s4_valid && s4_mode == MODE_DRAIN;
  assign event_rec = '{
          hdr: '{
              time_ns: time_ns,
              flow_id: s4_entry.flow_id,
              slot: s4_entry.slot_valid ? 32'(s4_entry.slot) : '1,
              count: 32'(s4_taken_chunks),
              flags: '0,
              reason: {5'd0, s4_op.detached ? OP_CLEANUP : s4_op.op},
              kind: EVENT_EVICTION
          },
          body: body
      };

  // Marking a victim
  assign mark_done = s4_valid && s4_op.op == OP_MARK;
  assign mark_ok = s4_mode == MODE_MARK;
  assign mark_tag = s4_op.tag;
  assign mark_slot_valid = s4_entry.slot_valid;
  assign mark_slot = s4_entry.slot;
  assign mark_flow_id = s4_entry.flow_id;
  assign mark_chunks = s4_chunks;

  assign evict_done = s4_valid && (s4_op.op == OP_EVICT || s4_op.op == OP_CLEANUP);
  assign evict_done_tag = s4_op.tag;

  // ---------------------------------------------------------------------------
  // Stage holders for the hazard check
  // ---------------------------------------------------------------------------

  assign late_valid = {s4_valid, s3_valid};
  assign late_holder = {target, s3.op.holder};
  assign late_holder_valid = {s4_op.holder_valid || held, s3.op.holder_valid};

  // Statistics
  assign stats = '{
          held: held,
          held_drop: is_hold && final_status != HOLD_HELD && final_status != HOLD_UNCHECKED,
          unchecked: is_hold && final_status == HOLD_UNCHECKED,
          conflict: s4_valid && s4_op.op == OP_REFUSE,
          eviction: event_valid && (s4_op.op != OP_RELEASE || s4_op.detached),
          copy_error: 1'b0
      };

endmodule
