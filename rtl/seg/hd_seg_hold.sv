// =============================================================================
// hd_seg_hold.sv: holder table pipeline
// =============================================================================

// Every change to a holder entry passes this pipeline, one op a cycle: the
// read a cycle after acceptance, offsets from the scan point (S0), run ends
// (S1), comparisons (S2), then the decision (S3) in hd_seg_decide and the
// entry write with all outputs (S4) in hd_seg_commit. An op is not accepted
// while an op on the same holder is in flight, so the entry read is always
// the latest. Engines send one request per flow at a time, so only the
// internal ops can meet them on a holder. A hold that starts inside a run
// leaves S4 for a walk of its run and comes back as a source of its own,
// and its holder stays locked meanwhile.
module hd_seg_hold
  import hd_pkg::*;
  import hd_seg_pkg::*;
#(
    parameter  int HOLDER_BITS   = HOLDER_W,
    parameter  int QUEUE_DEPTH   = 16,
    localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic             [         TIME_W-1:0]               time_ns,
    // Engine requests
    input  logic             [        ENGINES-1:0]               hold_valid,
    output logic             [        ENGINES-1:0]               hold_ready,
    input  hd_hold_req_t     [        ENGINES-1:0]               hold_req,
    output logic             [        ENGINES-1:0]               hold_rsp_valid,
    output hd_hold_rsp_t                                         hold_rsp,
    input  logic             [        ENGINES-1:0]               flow_valid,
    output logic             [        ENGINES-1:0]               flow_ready,
    input  hd_seg_flow_req_t [        ENGINES-1:0]               flow_req,
    output logic             [        ENGINES-1:0]               flow_rsp_valid,
    output hd_seg_flow_rsp_t                                     flow_rsp,
    // Internal ops from the eviction control
    input  logic                                                 internal_valid,
    output logic                                                 internal_ready,
    input  seg_op_t                                              internal_op,
    input  logic             [      EVICTIONS-1:0][HOLDER_W-1:0] victim_holder,
    // Outcomes of comparisons, resumed as ops
    input  logic                                                 result_valid,
    output logic                                                 result_ready,
    input  seg_op_t                                              result_op,
    // Slots of holders from the binder
    input  logic                                                 note_valid,
    output logic                                                 note_ready,
    input  logic             [       HOLDER_W-1:0]               note_holder,
    input  logic             [      FLOW_ID_W-1:0]               note_flow_id,
    input  logic             [         SLOT_W-1:0]               note_slot,
    // First chunk of a held frame
    input  logic                                                 alloc_valid,
    input  logic             [        CHUNK_W-1:0]               alloc_chunk,
    output logic                                                 alloc_take,
    input  logic             [          CHUNK_W:0]               free_count,
    input  logic                                                 copy_take,
    // Fill of the queues downstream
    input  logic             [   COPY_COUNT_W-1:0]               copy_count,
    input  logic             [                4:0]               move_count,
    input  logic             [  QUEUE_COUNT_W-1:0]               read_count,
    input  logic             [  QUEUE_COUNT_W-1:0]               event_count,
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
    // Frame record reads of the run walk, in cycles the read-back leaves
    output logic                                                 walk_read,
    output logic             [        CHUNK_W-1:0]               walk_read_chunk,
    input  logic                                                 walk_read_grant,
    input  seg_frame_t                                           walk_record,
    input  logic             [        CHUNK_W-1:0]               walk_next,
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
    output logic                                                 victim_read,
    output logic             [       HOLDER_W-1:0]               victim_read_holder,
    output logic             [HOLDER_CHUNKS_W-1:0]               victim_read_chunks,
    output logic                                                 victim_emptied,
    output logic                                                 slot_given,
    output logic             [       HOLDER_W-1:0]               slot_given_holder,
    output logic             [         SLOT_W-1:0]               slot_given_slot,
    output logic                                                 holders_full,
    output hd_seg_stat_t                                         stats
);

  localparam int HOLDER_COUNT = 1 << HOLDER_BITS;
  localparam int PIPE = 6;
  localparam logic [FRAMES_W-1:0] FRAMES_CHECKED = FRAMES_W'(MAX_HELD_FRAMES);

  function automatic logic [SEQ_W-1:0] seq_max(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  localparam int SOURCE_CODES = 1 << OP_SOURCE_W;

  logic    [  OP_SOURCES-1:0] request;
  seg_op_t [SOURCE_CODES-1:0] source_op;
  logic    [  OP_SOURCES-1:0] grant;
  logic                       accept;
  logic                       compare_room;
  logic                       walk_valid;
  seg_op_t                    walk_op;

  hd_seg_intake #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_intake (
      .clk            (clk),
      .rst_n          (rst_n),
      .hold_valid     (hold_valid),
      .hold_ready     (hold_ready),
      .hold_req       (hold_req),
      .flow_valid     (flow_valid),
      .flow_ready     (flow_ready),
      .flow_req       (flow_req),
      .internal_valid (internal_valid),
      .internal_op    (internal_op),
      .victim_holder  (victim_holder),
      .result_valid   (result_valid),
      .result_op      (result_op),
      .note_valid     (note_valid),
      .note_ready     (note_ready),
      .note_holder    (note_holder),
      .note_flow_id   (note_flow_id),
      .note_slot      (note_slot),
      .walk_valid     (walk_valid),
      .walk_op        (walk_op),
      .copy_count     (copy_count),
      .move_count     (move_count),
      .read_count     (read_count),
      .event_count    (event_count),
      .compare_room   (compare_room),
      .request        (request),
      .source_op      (source_op),
      .accept         (accept),
      .grant          (grant)
  );

  // ---------------------------------------------------------------------------
  // Arbitration and hazard
  // ---------------------------------------------------------------------------

  logic    [OP_SOURCE_W-1:0]               grant_index;
  logic                                    grant_valid;
  logic                                    hazard;
  logic                                    locked;
  logic                                    walk_write_wait;
  logic    [      WALKS-1:0]               lock_valid;
  logic    [      WALKS-1:0][HOLDER_W-1:0] lock_holder;
  seg_op_t                                 granted;

  logic    [       PIPE-1:0]               stage_valid;
  logic    [       PIPE-1:0][HOLDER_W-1:0] stage_holder;
  logic    [       PIPE-1:0]               stage_holder_valid;

  hd_arb_rr #(
      .N(OP_SOURCES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (accept || (grant_valid && locked && !hazard)),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  assign granted = source_op[grant_index];

  always_comb begin
    hazard = 1'b0;
    for (int stage = 0; stage < PIPE; stage++) begin
      if (stage_valid[stage] && stage_holder_valid[stage] && granted.holder_valid &&
          stage_holder[stage] == granted.holder) begin
        hazard = 1'b1;
      end
    end
  end

  // An op on a holder locked for a walk is passed over, so the ops of other
  // holders keep their rate, and it is offered again on its next turn. The
  // walk's own hold finds no op of its holder in flight.
  always_comb begin
    locked = 1'b0;
    for (int index = 0; index < WALKS; index++) begin
      if (lock_valid[index] && granted.holder_valid && lock_holder[index] == granted.holder &&
          !grant[WALK_SOURCE]) begin
        locked = 1'b1;
      end
    end
  end

  assign accept = grant_valid && !hazard && !locked && !walk_write_wait;
  assign internal_ready = accept && grant[2*ENGINES];
  assign result_ready = accept && grant[2*ENGINES+1];

  // The accepted op is registered before the table read, so the arbiter and
  // the hazard check stay off the address and enable of some 2,400 macros
  logic    taken_valid;
  seg_op_t taken_op;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_valid <= 1'b0;
    end else begin
      taken_valid <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      taken_op <= granted;
    end
  end

  // ---------------------------------------------------------------------------
  // Holder RAM
  // ---------------------------------------------------------------------------

  logic                          table_write;
  logic        [HOLDER_BITS-1:0] table_write_address;
  seg_holder_t                   table_write_data;
  seg_holder_t                   table_read_data;

  hd_ram_1r1w #(
      .WIDTH($bits(seg_holder_t)),
      .DEPTH(HOLDER_COUNT)
  ) u_table (
      .clk          (clk),
      .write_enable (table_write),
      .write_address(table_write_address),
      .write_data   (table_write_data),
      .read_enable  (taken_valid),
      .read_address (taken_op.holder[HOLDER_BITS-1:0]),
      .read_data    (table_read_data)
  );

  // The table has no reset sweep. An entry is trusted only when an op has
  // written it since reset, which the written bits record.
  logic [HOLDER_COUNT-1:0] written;

  // ---------------------------------------------------------------------------
  // S0: entry and offsets from the scan point
  // ---------------------------------------------------------------------------

  logic    s0_valid;
  seg_op_t s0_op;
  logic    s0_written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
    end else begin
      s0_valid <= taken_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (taken_valid) begin
      s0_op      <= taken_op;
      s0_written <= written[taken_op.holder[HOLDER_BITS-1:0]];
    end
  end

  // A hold or advance naming a holder that another flow now owns finds no
  // runs; a mark needs only a live entry
  seg_holder_t s0_entry;
  logic        s0_owned;
  logic        s0_advance;

  // An advance, and its second pass after a comparison, has its end in seq
  // and its start as the reference
  assign s0_advance = s0_op.op == OP_ADVANCE || s0_op.op == OP_RESUME || s0_op.op == OP_REFUSE;

  always_comb begin
    s0_entry = table_read_data;
    s0_entry.valid = table_read_data.valid && s0_written && s0_op.holder_valid;
    s0_owned = s0_entry.valid && ((s0_op.op == OP_MARK) || (s0_entry.flow_id == s0_op.flow_id));
    if (!s0_owned) begin
      for (int run = 0; run < RUNS; run++) begin
        s0_entry.runs[run].frames = '0;
      end
    end
  end

  logic                               s1_valid;
  seg_op_t                            s1_op;
  seg_holder_t                        s1_entry;
  logic                               s1_owned;
  logic        [SEQ_W-1:0]            s1_start;
  logic        [SEQ_W-1:0]            s1_span;
  logic        [ RUNS-1:0][SEQ_W-1:0] s1_run_base;
  logic        [ RUNS-1:0][SEQ_W-1:0] s1_end_sum;
  logic        [ RUNS-1:0][SEQ_W-1:0] s1_end_carry;
  logic        [ RUNS-1:0][SEQ_W-1:0] s1_last_sum;
  logic        [ RUNS-1:0][SEQ_W-1:0] s1_last_carry;
  logic        [ RUNS-1:0][SEQ_W-1:0] s1_gap_sum;
  logic        [ RUNS-1:0][SEQ_W-1:0] s1_gap_carry;
  logic        [ RUNS-1:0][SEQ_W-1:0] run_base;
  logic        [ RUNS-1:0][SEQ_W-1:0] previous_start;
  logic        [ RUNS-1:0][SEQ_W-1:0] previous_length;

  // Carry-save row of a + b + c, with the carry shifted up and a one in
  // its low bit, which completes the negation of a complemented term
  function automatic logic [SEQ_W-1:0] csa_sum(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b,
                                               logic [SEQ_W-1:0] c);
    return a ^ b ^ c;
  endfunction

  // The carry out of the top bit leaves the word
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SEQ_W-1:0] csa_carry(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b,
                                                 logic [SEQ_W-1:0] c);
    logic [SEQ_W-1:0] majority;
    majority = (a & b) | (a & c) | (b & c);
    return {majority[SEQ_W-2:0], 1'b1};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int run = 0; run < RUNS; run++) begin
      run_base[run] = table_read_data.runs[run].dir ? s0_op.other_point : s0_op.scan_point;
      previous_start[run] = table_read_data.runs[(run==0)?0 : run-1].start;
      previous_length[run] = SEQ_W'(table_read_data.runs[(run==0)?0 : run-1].length);
    end
  end

  logic [          RUNS-1:0] s1_first_of_dir;
  logic [FRAME_CHUNKS_W-1:0] s1_frame_chunks;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= s0_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_valid) begin
      s1_op <= s0_op;
      s1_entry <= s0_entry;
      s1_owned <= s0_owned;
      s1_start <= s0_advance ? '0 : s0_op.seq - s0_op.scan_point;
      s1_span <= s0_advance ? s0_op.seq - s0_op.scan_point :
          SEQ_W'(s0_op.length) + SEQ_W'(s0_op.fin);
      // Offsets from the points are taken in S1, off the path from the
      // table's read mux. Sums of three terms pass one carry-save row here,
      // so S1 has a single adder, because two chained adders in S1 and an
      // adder behind the read mux in S0 both missed the clock.
      for (int run = 0; run < RUNS; run++) begin
        s1_run_base[run] <= run_base[run];
        s1_end_sum[run] <= csa_sum(
            table_read_data.runs[run].start,
            SEQ_W'(table_read_data.runs[run].length),
            ~run_base[run]
        );
        s1_end_carry[run] <= csa_carry(
            table_read_data.runs[run].start,
            SEQ_W'(table_read_data.runs[run].length),
            ~run_base[run]
        );
        s1_last_sum[run] <= csa_sum(
            table_read_data.runs[run].start,
            SEQ_W'(table_read_data.runs[run].last_offset),
            ~run_base[run]
        );
        s1_last_carry[run] <= csa_carry(
            table_read_data.runs[run].start,
            SEQ_W'(table_read_data.runs[run].last_offset),
            ~run_base[run]
        );
        s1_gap_sum[run] <= csa_sum(
            table_read_data.runs[run].start, ~previous_start[run], ~previous_length[run]
        );
        s1_gap_carry[run] <= csa_carry(
            table_read_data.runs[run].start, ~previous_start[run], ~previous_length[run]
        );
        s1_first_of_dir[run] <= (run == 0) ||
            (s0_entry.runs[(run == 0) ? 0 : run-1].dir != s0_entry.runs[run].dir);
      end
      s1_frame_chunks <= chunks_of(s0_op.frame_len);
    end
  end

  // ---------------------------------------------------------------------------
  // S1: run ends and sums
  // ---------------------------------------------------------------------------

  logic                                                   s2_valid;
  seg_op_t                                                s2_op;
  seg_holder_t                                            s2_entry;
  logic                                                   s2_owned;
  logic        [          SEQ_W-1:0]                      s2_start;
  logic        [          SEQ_W-1:0]                      s2_end;
  logic        [          SEQ_W-1:0]                      s2_span;
  logic        [           RUNS-1:0][          SEQ_W-1:0] s2_run_start;
  logic        [           RUNS-1:0][          SEQ_W-1:0] s2_run_end;
  logic        [           RUNS-1:0][          SEQ_W-1:0] s2_run_last;
  logic        [           RUNS-1:0][          SEQ_W-1:0] s2_gap_length;
  logic        [ FRAME_CHUNKS_W-1:0]                      s2_frame_chunks;
  logic        [HOLDER_CHUNKS_W-1:0]                      s2_chunks;
  logic        [         RUNS/2-1:0][HOLDER_CHUNKS_W-1:0] s2_chunk_pair;
  logic        [         RUNS/2-1:0][          SEQ_W-1:0] s2_held_pair;
  logic        [          SEQ_W-1:0]                      s2_held;
  logic        [         RUNS/2-1:0][HOLDER_CHUNKS_W-1:0] chunk_pair;
  logic        [         RUNS/2-1:0][          SEQ_W-1:0] held_pair;

  always_comb begin
    chunk_pair = '0;
    held_pair  = '0;
    for (int run = 0; run < RUNS; run++) begin
      if (run_valid(s1_entry.runs[run].frames)) begin
        chunk_pair[run/2] = chunk_pair[run/2] + s1_entry.runs[run].chunks;
        held_pair[run/2]  = held_pair[run/2] + SEQ_W'(s1_entry.runs[run].length);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_op    <= s1_op;
      s2_entry <= s1_entry;
      s2_owned <= s1_owned;
      s2_start <= s1_start;
      s2_end   <= s1_start + s1_span;
      s2_span  <= s1_span;
      // Gaps in front of the runs, for an eviction's skipped ranges. A run
      // that follows one of its own direction starts its gap at the end of
      // that run.
      for (int run = 0; run < RUNS; run++) begin
        s2_gap_length[run] <= s1_first_of_dir[run] ? s1_entry.runs[run].start - s1_run_base[run] :
            s1_gap_sum[run] + s1_gap_carry[run] + 1'b1;
        s2_run_start[run] <= s1_entry.runs[run].start - s1_run_base[run];
      end
      s2_frame_chunks <= s1_frame_chunks;
      s2_chunk_pair   <= chunk_pair;
      s2_held_pair    <= held_pair;
      for (int run = 0; run < RUNS; run++) begin
        s2_run_end[run]  <= s1_end_sum[run] + s1_end_carry[run];
        s2_run_last[run] <= s1_last_sum[run] + s1_last_carry[run];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // S2: comparisons
  // ---------------------------------------------------------------------------

  // Held bytes and chunks are summed in pairs in S1 and in full here,
  // because eight lengths in one stage missed the clock
  always_comb begin
    s2_held   = '0;
    s2_chunks = '0;
    for (int pair = 0; pair < RUNS / 2; pair++) begin
      s2_held   = s2_held + s2_held_pair[pair];
      s2_chunks = s2_chunks + s2_chunk_pair[pair];
    end
  end

  // For a hold, a run is touched when the segment overlaps it or abuts it.
  // For an advance, a run is ready when it starts at or below the segment's
  // end, and overlapped when it starts below it. Offsets of held data are
  // below 2^31, so they compare unsigned.
  logic [RUNS-1:0] valid_run;
  logic [RUNS-1:0] same_dir;
  logic [RUNS-1:0] earlier;
  logic [RUNS-1:0] touch;
  logic [RUNS-1:0] front;
  logic [RUNS-1:0] back;
  logic [RUNS-1:0] crowded;
  logic [RUNS-1:0] two_frames;
  logic [RUNS-1:0] ready_run;
  logic [RUNS-1:0] overlap;
  logic [RUNS-1:0][SEQ_W-1:0] reach;

  always_comb begin
    for (int run = 0; run < RUNS; run++) begin
      valid_run[run] = run_valid(s2_entry.runs[run].frames);
      same_dir[run] = valid_run[run] && s2_entry.runs[run].dir == s2_op.dir;
      earlier[run] = valid_run[run] && ((s2_entry.runs[run].dir < s2_op.dir) ||
          (same_dir[run] && s2_run_start[run] < s2_start));
      touch[run] = same_dir[run] && !(s2_end < s2_run_start[run]) && !(s2_start > s2_run_end[run]);
      front[run] = s2_start < s2_run_start[run];
      back[run] = s2_start >= s2_run_last[run];
      crowded[run] = s2_entry.runs[run].frames > FRAMES_CHECKED && s2_end > s2_run_start[run] &&
          s2_start < s2_run_end[run];
      ready_run[run] = same_dir[run] && s2_run_start[run] <= s2_end;
      overlap[run] = same_dir[run] && s2_run_start[run] < s2_end;
      reach[run] = seq_max(s2_run_end[run], s2_end);
      two_frames[run] = s2_entry.runs[run].frames == FRAMES_W'(2);
    end
  end

  // ---------------------------------------------------------------------------
  // S3 and S4
  // ---------------------------------------------------------------------------

  seg_judge_t                               judge;
  logic         [        1:0]               late_valid;
  logic         [        1:0][HOLDER_W-1:0] late_holder;
  logic         [        1:0]               late_holder_valid;
  logic                                     decided_valid;
  seg_decided_t                             decided;
  logic         [  CHUNK_W:0]               promised;
  logic                                     walk_room;
  logic                                     commit_record_write;
  logic         [CHUNK_W-1:0]               commit_record_chunk;
  seg_frame_t                               commit_record;
  logic                                     commit_next_write;
  logic         [CHUNK_W-1:0]               commit_next_chunk;
  logic         [CHUNK_W-1:0]               commit_next_frame;

  assign judge = '{
          op: s2_op,
          entry: s2_entry,
          owned: s2_owned,
          start: s2_start,
          span: s2_span,
          run_start: s2_run_start,
          run_last: s2_run_last,
          reach: reach,
          gap_length: s2_gap_length,
          frame_chunks: s2_frame_chunks,
          chunks: s2_chunks,
          held: s2_held,
          valid_run: valid_run,
          earlier: earlier,
          touch: touch,
          front: front,
          back: back,
          crowded: crowded,
          two_frames: two_frames,
          ready: ready_run,
          overlap: overlap
      };

  hd_seg_decide u_decide (
      .clk            (clk),
      .rst_n          (rst_n),
      .judge_valid    (s2_valid),
      .judge          (judge),
      .free_count     (free_count),
      .promised       (promised),
      .walk_room      (walk_room),
      .s3_valid       (late_valid[0]),
      .s3_holder      (late_holder[0]),
      .s3_holder_valid(late_holder_valid[0]),
      .decided_valid  (decided_valid),
      .decided        (decided)
  );

  hd_seg_commit #(
      .HOLDER_BITS(HOLDER_BITS)
  ) u_commit (
      .clk                (clk),
      .rst_n              (rst_n),
      .time_ns            (time_ns),
      .decided_valid      (decided_valid),
      .decided            (decided),
      .late_valid         (late_valid[1]),
      .late_holder        (late_holder[1]),
      .late_holder_valid  (late_holder_valid[1]),
      .compare_room       (compare_room),
      .promised           (promised),
      .table_write        (table_write),
      .table_write_address(table_write_address),
      .table_write_data   (table_write_data),
      .hold_rsp_valid     (hold_rsp_valid),
      .hold_rsp           (hold_rsp),
      .flow_rsp_valid     (flow_rsp_valid),
      .flow_rsp           (flow_rsp),
      .alloc_valid        (alloc_valid),
      .alloc_chunk        (alloc_chunk),
      .alloc_take         (alloc_take),
      .copy_take          (copy_take),
      .copy_valid         (copy_valid),
      .copy_job           (copy_job),
      .move_valid         (move_valid),
      .move               (move),
      .read_valid         (read_valid),
      .read_job           (read_job),
      .record_write       (commit_record_write),
      .record_chunk       (commit_record_chunk),
      .record             (commit_record),
      .next_write         (commit_next_write),
      .next_chunk         (commit_next_chunk),
      .next_frame         (commit_next_frame),
      .event_valid        (event_valid),
      .event_rec          (event_rec),
      .mark_done          (mark_done),
      .mark_ok            (mark_ok),
      .mark_tag           (mark_tag),
      .mark_slot_valid    (mark_slot_valid),
      .mark_slot          (mark_slot),
      .mark_flow_id       (mark_flow_id),
      .mark_chunks        (mark_chunks),
      .evict_done         (evict_done),
      .evict_done_tag     (evict_done_tag),
      .victim_read       (victim_read),
      .victim_read_holder(victim_read_holder),
      .victim_read_chunks(victim_read_chunks),
      .victim_emptied     (victim_emptied),
      .slot_given         (slot_given),
      .slot_given_holder  (slot_given_holder),
      .slot_given_slot    (slot_given_slot),
      .holders_full       (holders_full),
      .stats              (stats)
  );

  // ---------------------------------------------------------------------------
  // Run walk
  // ---------------------------------------------------------------------------

  logic                     walk_start;
  logic                     walk_record_write;
  logic       [CHUNK_W-1:0] walk_record_chunk;
  seg_frame_t               walk_record_data;
  logic                     walk_next_write;
  logic       [CHUNK_W-1:0] walk_next_chunk;
  logic       [CHUNK_W-1:0] walk_next_target;

  assign walk_start = decided_valid && decided.mode == MODE_WALK;

  hd_seg_walk u_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (walk_start),
      .start_op       (decided.op),
      .start_first    (decided.joined.first),
      .start_run_start(decided.joined.start),
      .start_join     (decided.link_valid),
      .start_join_from(decided.link_from),
      .start_join_to  (decided.link_target),
      .room           (walk_room),
      .lock_valid     (lock_valid),
      .lock_holder    (lock_holder),
      .read           (walk_read),
      .read_chunk     (walk_read_chunk),
      .read_grant     (walk_read_grant),
      .record         (walk_record),
      .next_frame     (walk_next),
      .write_wait     (walk_write_wait),
      .write_free     (!commit_record_write && !commit_next_write),
      .record_write   (walk_record_write),
      .record_chunk   (walk_record_chunk),
      .record_data    (walk_record_data),
      .next_write     (walk_next_write),
      .next_chunk     (walk_next_chunk),
      .next_target    (walk_next_target),
      .op_valid       (walk_valid),
      .op_ready       (accept && grant[WALK_SOURCE]),
      .op             (walk_op)
  );

  // The walk writes only in cycles that S4 leaves free
  assign record_write = commit_record_write || walk_record_write;
  assign record_chunk = walk_record_write ? walk_record_chunk : commit_record_chunk;
  assign record       = walk_record_write ? walk_record_data : commit_record;
  assign next_write   = commit_next_write || walk_next_write;
  assign next_chunk   = walk_next_write ? walk_next_chunk : commit_next_chunk;
  assign next_frame   = walk_next_write ? walk_next_target : commit_next_frame;

  // One process for all the bits, so that the cycle-based simulator sets
  // one bit per write instead of testing every holder at each edge
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      /* verilator lint_off WIDTHCONCAT */
      written <= '0;
      /* verilator lint_on WIDTHCONCAT */
    end else if (table_write) begin
      written[table_write_address] <= 1'b1;
    end
  end

  assign stage_valid = {late_valid, s2_valid, s1_valid, s0_valid, taken_valid};
  assign stage_holder = {late_holder, s2_op.holder, s1_op.holder, s0_op.holder, taken_op.holder};
  assign stage_holder_valid = {
    late_holder_valid,
    s2_op.holder_valid,
    s1_op.holder_valid,
    s0_op.holder_valid,
    taken_op.holder_valid
  };

endmodule
