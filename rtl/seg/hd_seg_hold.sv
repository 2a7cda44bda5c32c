// =============================================================================
// hd_seg_hold.sv: holder table pipeline
// =============================================================================

// Every change to a holder entry passes this pipeline, one op a cycle: the
// read at acceptance, offsets from the scan point (S0), run ends (S1),
// comparisons (S2), decision (S3), and the entry write with all outputs
// (S4). An op is not accepted while an op on the same holder is in flight,
// so the entry read is always the latest. Engines send one request per flow
// at a time, so only the internal ops can meet them on a holder.
module hd_seg_hold
  import hd_pkg::*;
  import hd_seg_pkg::*;
#(
    parameter int HOLDER_BITS = HOLDER_W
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
    // First chunk of a held frame
    input  logic                                                 alloc_valid,
    input  logic             [        CHUNK_W-1:0]               alloc_chunk,
    output logic                                                 alloc_take,
    input  logic             [          CHUNK_W:0]               free_count,
    input  logic                                                 copy_take,
    // Room downstream, for every op in flight
    input  logic                                                 copy_room,
    input  logic                                                 move_room,
    input  logic                                                 read_room,
    input  logic                                                 event_room,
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
  localparam int PIPE = 5;
  localparam logic [SEQ_W-1:0] HELD_LIMIT = SEQ_W'(MAX_HELD_BYTES);
  localparam logic [FRAMES_W-1:0] FRAMES_MAX = '1;
  localparam logic [FRAMES_W-1:0] FRAMES_CHECKED = FRAMES_W'(MAX_HELD_FRAMES);
  localparam logic [CHUNK_W:0] FRAME_SLACK = (CHUNK_W + 1)'(FRAME_CHUNKS_MAX);

  function automatic logic [FRAMES_W-1:0] frames_add(logic [FRAMES_W:0] sum);
    return sum[FRAMES_W] ? FRAMES_MAX : sum[FRAMES_W-1:0];
  endfunction

  function automatic logic [SEQ_W-1:0] seq_max(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // ---------------------------------------------------------------------------
  // Requests as ops
  // ---------------------------------------------------------------------------

  localparam int SOURCE_CODES = 1 << OP_SOURCE_W;
  localparam int TAG_CODES = 1 << EVICT_W;

  logic    [OP_SOURCES-1:0]   request;
  seg_op_t [SOURCE_CODES-1:0] source_op;
  logic    [TAG_CODES-1:0][HOLDER_W-1:0] victim;

  // Indexed by codes that can pass the arrays' ends, so padded
  assign victim = (TAG_CODES * HOLDER_W)'(victim_holder);
  for (genvar source = OP_SOURCES; source < SOURCE_CODES; source++) begin : g_pad
    assign source_op[source] = '0;
  end

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_source
    always_comb begin
      source_op[engine]                = '0;
      source_op[engine].op             = OP_HOLD;
      source_op[engine].engine         = ENGINE_W'(engine);
      source_op[engine].cell_index     = hold_req[engine].cell_index;
      source_op[engine].holder_valid   = hold_req[engine].holder_valid;
      source_op[engine].holder         = hold_req[engine].holder;
      source_op[engine].slot_valid     = hold_req[engine].slot_valid;
      source_op[engine].slot           = hold_req[engine].slot;
      source_op[engine].flow_id        = hold_req[engine].flow_id;
      source_op[engine].dir            = hold_req[engine].dir;
      source_op[engine].scan_point     = hold_req[engine].scan_point;
      source_op[engine].other_point    = hold_req[engine].scan_point;
      source_op[engine].seq            = hold_req[engine].seq;
      source_op[engine].length         = hold_req[engine].length;
      source_op[engine].fin            = hold_req[engine].fin;
      source_op[engine].handle         = hold_req[engine].handle;
      source_op[engine].frame_len      = hold_req[engine].frame_len;
      source_op[engine].payload_offset = hold_req[engine].payload_offset;
      source_op[engine].tcp_flags      = hold_req[engine].tcp_flags;
      source_op[engine].timestamp      = hold_req[engine].timestamp;
    end

    always_comb begin
      source_op[ENGINES+engine]              = '0;
      source_op[ENGINES+engine].engine       = ENGINE_W'(engine);
      source_op[ENGINES+engine].cell_index   = flow_req[engine].cell_index;
      source_op[ENGINES+engine].flow_id      = flow_req[engine].flow_id;
      source_op[ENGINES+engine].tag          = flow_req[engine].tag;
      source_op[ENGINES+engine].dir          = flow_req[engine].dir;
      source_op[ENGINES+engine].handle       = flow_req[engine].handle;
      source_op[ENGINES+engine].holder_valid = flow_req[engine].holder_valid;
      source_op[ENGINES+engine].holder       = flow_req[engine].holder;
      case (flow_req[engine].op)
        SEGOP_EVICT: begin
          source_op[ENGINES+engine].op = OP_EVICT;
          source_op[ENGINES+engine].holder_valid = 1'b1;
          source_op[ENGINES+engine].holder = victim[flow_req[engine].tag];
          source_op[ENGINES+engine].claimed = flow_req[engine].holder_valid &&
              flow_req[engine].holder == victim[flow_req[engine].tag];
          source_op[ENGINES+engine].scan_point = flow_req[engine].seq;
          source_op[ENGINES+engine].other_point = flow_req[engine].end_seq;
        end
        SEGOP_RELEASE: begin
          source_op[ENGINES+engine].op = OP_RELEASE;
          source_op[ENGINES+engine].scan_point = flow_req[engine].seq;
          source_op[ENGINES+engine].other_point = flow_req[engine].end_seq;
        end
        default: begin
          // Offsets of an advance are taken from the segment's start
          source_op[ENGINES+engine].op = OP_ADVANCE;
          source_op[ENGINES+engine].scan_point = flow_req[engine].seq;
          source_op[ENGINES+engine].other_point = flow_req[engine].seq;
          source_op[ENGINES+engine].seq = flow_req[engine].end_seq;
        end
      endcase
    end
  end

  assign source_op[2*ENGINES] = internal_op;

  // Ops other than holds wait for room; a hold that finds none is refused
  logic flow_room;
  assign flow_room = read_room && event_room && move_room;
  assign request   = {internal_valid && flow_room, flow_valid & {ENGINES{flow_room}}, hold_valid};

  // ---------------------------------------------------------------------------
  // Arbitration and hazard
  // ---------------------------------------------------------------------------

  logic    [ OP_SOURCES-1:0]               grant;
  logic    [OP_SOURCE_W-1:0]               grant_index;
  logic                                    grant_valid;
  logic                                    accept;
  logic                                    hazard;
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
      .advance    (accept),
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

  assign accept = grant_valid && !hazard;
  assign hold_ready = accept ? grant[ENGINES-1:0] : '0;
  assign flow_ready = accept ? grant[2*ENGINES-1:ENGINES] : '0;
  assign internal_ready = accept && grant[2*ENGINES];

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
      .read_enable  (accept),
      .read_address (granted.holder[HOLDER_BITS-1:0]),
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
      s0_valid <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      s0_op      <= granted;
      s0_written <= written[granted.holder[HOLDER_BITS-1:0]];
    end
  end

  // A hold or advance naming a holder that another flow now owns finds no
  // runs; a mark needs only a live entry
  seg_holder_t s0_entry;
  logic        s0_owned;

  always_comb begin
    s0_entry = table_read_data;
    s0_entry.valid = table_read_data.valid && s0_written && s0_op.holder_valid;
    s0_owned = s0_entry.valid && ((s0_op.op == OP_MARK) || (s0_entry.flow_id == s0_op.flow_id));
    if (!s0_owned) begin
      for (int run = 0; run < RUNS; run++) begin
        s0_entry.runs[run].valid = 1'b0;
      end
    end
  end

  logic                                        s1_valid;
  seg_op_t                                     s1_op;
  seg_holder_t                                 s1_entry;
  logic                                        s1_owned;
  logic        [         SEQ_W-1:0]            s1_start;
  logic        [         SEQ_W-1:0]            s1_span;
  logic        [          RUNS-1:0][SEQ_W-1:0] s1_run_start;
  logic        [FRAME_CHUNKS_W-1:0]            s1_frame_chunks;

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
      // An advance's end is its seq field, and its start is the reference
      s1_start <= (s0_op.op == OP_ADVANCE) ? '0 : s0_op.seq - s0_op.scan_point;
      s1_span <= (s0_op.op == OP_ADVANCE) ? s0_op.seq - s0_op.scan_point :
          SEQ_W'(s0_op.length) + SEQ_W'(s0_op.fin);
      for (int run = 0; run < RUNS; run++) begin
        s1_run_start[run] <= s0_entry.runs[run].start -
            (s0_entry.runs[run].dir ? s0_op.other_point : s0_op.scan_point);
      end
      s1_frame_chunks <= chunks_of(s0_op.frame_len);
    end
  end

  // ---------------------------------------------------------------------------
  // S1: run ends and sums
  // ---------------------------------------------------------------------------

  logic                                         s2_valid;
  seg_op_t                                      s2_op;
  seg_holder_t                                  s2_entry;
  logic                                         s2_owned;
  logic        [          SEQ_W-1:0]            s2_start;
  logic        [          SEQ_W-1:0]            s2_end;
  logic        [          SEQ_W-1:0]            s2_span;
  logic        [           RUNS-1:0][SEQ_W-1:0] s2_run_start;
  logic        [           RUNS-1:0][SEQ_W-1:0] s2_run_end;
  logic        [           RUNS-1:0][SEQ_W-1:0] s2_run_last;
  logic        [ FRAME_CHUNKS_W-1:0]            s2_frame_chunks;
  logic        [HOLDER_CHUNKS_W-1:0]            s2_chunks;
  logic        [          SEQ_W-1:0]            s2_held;
  logic        [HOLDER_CHUNKS_W-1:0]            chunk_sum;
  logic        [          SEQ_W-1:0]            held_sum;

  always_comb begin
    chunk_sum = '0;
    held_sum  = '0;
    for (int run = 0; run < RUNS; run++) begin
      if (s1_entry.runs[run].valid) begin
        chunk_sum = chunk_sum + s1_entry.runs[run].chunks;
        held_sum  = held_sum + SEQ_W'(s1_entry.runs[run].length);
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
      s2_op           <= s1_op;
      s2_entry        <= s1_entry;
      s2_owned        <= s1_owned;
      s2_start        <= s1_start;
      s2_end          <= s1_start + s1_span;
      s2_span         <= s1_span;
      s2_run_start    <= s1_run_start;
      s2_frame_chunks <= s1_frame_chunks;
      s2_chunks       <= chunk_sum;
      s2_held         <= held_sum;
      for (int run = 0; run < RUNS; run++) begin
        s2_run_end[run]  <= s1_run_start[run] + SEQ_W'(s1_entry.runs[run].length);
        s2_run_last[run] <= s1_run_start[run] + SEQ_W'(s1_entry.runs[run].last_offset);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // S2: comparisons
  // ---------------------------------------------------------------------------

  // For a hold, a run is touched when the segment overlaps it or abuts it.
  // For an advance, a run is ready when it starts at or below the segment's
  // end. Offsets of held data are below 2^31, so they compare unsigned.
  logic [RUNS-1:0] valid_run;
  logic [RUNS-1:0] same_dir;
  logic [RUNS-1:0] earlier;
  logic [RUNS-1:0] touch;
  logic [RUNS-1:0] front;
  logic [RUNS-1:0] back;
  logic [RUNS-1:0] crowded;
  logic [RUNS-1:0] ready_run;
  logic [RUNS-1:0] first_of_dir;
  logic [RUNS-1:0][SEQ_W-1:0] gap_length;
  logic [RUNS-1:0][SEQ_W-1:0] reach;

  always_comb begin
    for (int run = 0; run < RUNS; run++) begin
      valid_run[run] = s2_entry.runs[run].valid;
      same_dir[run] = valid_run[run] && s2_entry.runs[run].dir == s2_op.dir;
      earlier[run] = valid_run[run] && ((s2_entry.runs[run].dir < s2_op.dir) ||
          (same_dir[run] && s2_run_start[run] < s2_start));
      touch[run] = same_dir[run] && !(s2_end < s2_run_start[run]) && !(s2_start > s2_run_end[run]);
      front[run] = s2_start < s2_run_start[run];
      back[run] = s2_start >= s2_run_last[run];
      crowded[run] = s2_entry.runs[run].frames > FRAMES_CHECKED && s2_end > s2_run_start[run] &&
          s2_start < s2_run_end[run];
      ready_run[run] = same_dir[run] && s2_run_start[run] <= s2_end;
      first_of_dir[run] = (run == 0) ||
          (s2_entry.runs[(run == 0) ? 0 : run-1].dir != s2_entry.runs[run].dir);
      gap_length[run] = s2_run_start[run] -
          (first_of_dir[run] ? '0 : s2_run_end[(run == 0) ? 0 : run-1]);
      reach[run] = seq_max(s2_run_end[run], s2_end);
    end
  end

  logic                                         s3_valid;
  seg_op_t                                      s3_op;
  seg_holder_t                                  s3_entry;
  logic                                         s3_owned;
  logic        [          SEQ_W-1:0]            s3_start;
  logic        [          SEQ_W-1:0]            s3_span;
  logic        [           RUNS-1:0][SEQ_W-1:0] s3_run_start;
  logic        [           RUNS-1:0][SEQ_W-1:0] s3_run_last;
  logic        [           RUNS-1:0][SEQ_W-1:0] s3_reach;
  logic        [           RUNS-1:0][SEQ_W-1:0] s3_gap_length;
  logic        [ FRAME_CHUNKS_W-1:0]            s3_frame_chunks;
  logic        [HOLDER_CHUNKS_W-1:0]            s3_chunks;
  logic        [          SEQ_W-1:0]            s3_held;
  logic        [           RUNS-1:0]            s3_valid_run;
  logic        [           RUNS-1:0]            s3_earlier;
  logic        [           RUNS-1:0]            s3_touch;
  logic        [           RUNS-1:0]            s3_front;
  logic        [           RUNS-1:0]            s3_back;
  logic        [           RUNS-1:0]            s3_crowded;
  logic        [           RUNS-1:0]            s3_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_op           <= s2_op;
      s3_entry        <= s2_entry;
      s3_owned        <= s2_owned;
      s3_start        <= s2_start;
      s3_span         <= s2_span;
      s3_run_start    <= s2_run_start;
      s3_run_last     <= s2_run_last;
      s3_reach        <= reach;
      s3_gap_length   <= gap_length;
      s3_frame_chunks <= s2_frame_chunks;
      s3_chunks       <= s2_chunks;
      s3_held         <= s2_held;
      s3_valid_run    <= valid_run;
      s3_earlier      <= earlier;
      s3_touch        <= touch;
      s3_front        <= front;
      s3_back         <= back;
      s3_crowded      <= crowded;
      s3_ready        <= ready_run;
    end
  end

  // ---------------------------------------------------------------------------
  // S3: decision
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    MODE_NONE  = 3'd0,
    MODE_NEW   = 3'd1,
    MODE_FRONT = 3'd2,
    MODE_BACK  = 3'd3,
    MODE_JOIN  = 3'd4,
    MODE_TAKE  = 3'd5,
    MODE_DRAIN = 3'd6,
    MODE_MARK  = 3'd7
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
      touch_count   = touch_count + (RUN_W + 1)'(s3_touch[run]);
      run_count     = run_count + (RUN_W + 1)'(s3_valid_run[run]);
      earlier_count = earlier_count + (RUN_W + 1)'(s3_earlier[run]);
      ready_count   = ready_count + (RUN_W + 1)'(s3_ready[run]);
      if (s3_ready[run]) begin
        taken_chunks = taken_chunks + s3_entry.runs[run].chunks;
      end
    end
  end

  hd_prio_enc #(
      .N(RUNS)
  ) u_touch (
      .request(s3_touch),
      .index  (touch_first),
      .found  (touch_found)
  );

  hd_prio_enc #(
      .N(RUNS)
  ) u_ready (
      .request(s3_ready),
      .index  (ready_first),
      .found  (ready_found)
  );

  assign touch_next = touch_first + 1'b1;
  assign fresh = !s3_op.holder_valid || !s3_owned;
  assign share_short = !copy_room || !move_room ||
      free_count < (CHUNK_W + 1)'(promised) + (CHUNK_W + 1)'(s3_frame_chunks) + FRAME_SLACK;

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

    case (s3_op.op)
      OP_HOLD: begin
        if (touch_count > (RUN_W + 1)'(2)) begin
          status = HOLD_UNCHECKED;
        end else if (touch_count == (RUN_W + 1)'(1) &&
                     ((!s3_front[touch_first] && !s3_back[touch_first]) ||
                      s3_crowded[touch_first])) begin
          status = HOLD_UNCHECKED;
        end else if (touch_count == (RUN_W + 1)'(2) &&
                     (!s3_back[touch_first] || !s3_front[touch_next] ||
                      s3_crowded[touch_first] || s3_crowded[touch_next])) begin
          status = HOLD_UNCHECKED;
        end else if (touch_count == '0 && run_count == (RUN_W + 1)'(RUNS)) begin
          status = HOLD_HOLES;
        end else if (s3_held + s3_span > HELD_LIMIT) begin
          status = HOLD_BYTES;
        end else if (share_short) begin
          status = HOLD_SHARE;
        end

        // The new frame's fields that do not need its chunk; S4 adds it
        if (touch_count == '0) begin
          mode = MODE_NEW;
          joined.valid = 1'b1;
          joined.dir = s3_op.dir;
          joined.start = s3_op.seq;
          joined.length = RUN_LEN_W'(s3_span);
          joined.frames = FRAMES_W'(1);
          joined.chunks = HOLDER_CHUNKS_W'(s3_frame_chunks);
        end else if (touch_count == (RUN_W + 1)'(2)) begin
          mode = MODE_JOIN;
          joined = s3_entry.runs[touch_first];
          joined.length = RUN_LEN_W'(s3_reach[touch_next] - s3_run_start[touch_first]);
          joined.last_offset = RUN_LEN_W'(s3_run_last[touch_next] - s3_run_start[touch_first]);
          joined.last = s3_entry.runs[touch_next].last;
          joined.frames = frames_add((FRAMES_W + 1)'(s3_entry.runs[touch_first].frames) +
              (FRAMES_W + 1)'(s3_entry.runs[touch_next].frames) + 1'b1);
          joined.chunks = s3_entry.runs[touch_first].chunks + s3_entry.runs[touch_next].chunks +
              HOLDER_CHUNKS_W'(s3_frame_chunks);
          link_valid = 1'b1;
          link_from = s3_entry.runs[touch_first].last;
          record_next_valid = 1'b1;
          record_next = s3_entry.runs[touch_next].first;
        end else if (s3_front[touch_first]) begin
          mode = MODE_FRONT;
          joined = s3_entry.runs[touch_first];
          joined.start = s3_op.seq;
          joined.length = RUN_LEN_W'(s3_reach[touch_first] - s3_start);
          joined.last_offset = RUN_LEN_W'(s3_run_last[touch_first] - s3_start);
          joined.frames = frames_add((FRAMES_W + 1)'(s3_entry.runs[touch_first].frames) + 1'b1);
          joined.chunks = s3_entry.runs[touch_first].chunks + HOLDER_CHUNKS_W'(s3_frame_chunks);
          record_next_valid = 1'b1;
          record_next = s3_entry.runs[touch_first].first;
        end else begin
          mode = MODE_BACK;
          joined = s3_entry.runs[touch_first];
          joined.length = RUN_LEN_W'(s3_reach[touch_first] - s3_run_start[touch_first]);
          joined.last_offset = RUN_LEN_W'(s3_start - s3_run_start[touch_first]);
          joined.frames = frames_add((FRAMES_W + 1)'(s3_entry.runs[touch_first].frames) + 1'b1);
          joined.chunks = s3_entry.runs[touch_first].chunks + HOLDER_CHUNKS_W'(s3_frame_chunks);
          link_valid = 1'b1;
          link_from = s3_entry.runs[touch_first].last;
        end
      end
      OP_ADVANCE: begin
        mode = (s3_owned && ready_found) ? MODE_TAKE : MODE_NONE;
      end
      OP_MARK: begin
        mode = (s3_entry.valid && !s3_entry.evicting) ? MODE_MARK : MODE_NONE;
      end
      default: begin
        // Eviction, release and clean-up drain the whole entry
        drain_valid = s3_owned && (s3_op.op != OP_CLEANUP || s3_entry.evicting) &&
            (s3_op.op != OP_EVICT || s3_entry.evicting);
        drain_deliver = (s3_op.op == OP_RELEASE) || (s3_op.op == OP_EVICT && s3_op.claimed);
        mode = drain_valid ? MODE_DRAIN : MODE_NONE;
      end
    endcase
  end

  // Entry after the op, except for the new frame's chunk
  seg_run_t [RUNS-1:0] shifted_runs;
  seg_run_t [RUNS-1:0] taken_runs;

  always_comb begin
    shifted_runs = s3_entry.runs;
    taken_runs   = '0;
    case (mode)
      MODE_NEW: begin
        for (int run = 0; run < RUNS; run++) begin
          if (run == 32'(earlier_count)) begin
            shifted_runs[run] = joined;
          end else if (run > 32'(earlier_count)) begin
            shifted_runs[run] = s3_entry.runs[run-1];
          end
        end
      end
      MODE_JOIN: begin
        for (int run = 0; run < RUNS; run++) begin
          if (run == 32'(touch_first)) begin
            shifted_runs[run] = joined;
          end else if (run > 32'(touch_first)) begin
            shifted_runs[run] = (run + 1 < RUNS) ? s3_entry.runs[(run+1)%RUNS] : '0;
          end
        end
      end
      MODE_FRONT, MODE_BACK: begin
        shifted_runs[touch_first] = joined;
      end
      MODE_TAKE: begin
        for (int run = 0; run < RUNS; run++) begin
          if (run >= 32'(ready_first)) begin
            shifted_runs[run] = (run + 32'(ready_count) < RUNS) ?
                s3_entry.runs[(run+32'(ready_count))%RUNS] : '0;
          end
          if (run < 32'(ready_count)) begin
            taken_runs[run] = s3_entry.runs[(run+32'(ready_first))%RUNS];
          end
        end
      end
      MODE_DRAIN: begin
        shifted_runs = '0;
        taken_runs   = s3_entry.runs;
      end
      default: begin
      end
    endcase
  end

  // Skipped ranges of a drain, for its event
  hd_skip_range_t [RUNS-1:0] skipped;

  always_comb begin
    for (int run = 0; run < RUNS; run++) begin
      skipped[run].valid = s3_valid_run[run] && s3_gap_length[run] != '0;
      skipped[run].dir = s3_entry.runs[run].dir;
      skipped[run].spare = '0;
      skipped[run].length = (s3_gap_length[run] > SEQ_W'(24'hFFFFFF)) ? 24'hFFFFFF :
          s3_gap_length[run][23:0];
      skipped[run].start_seq = s3_entry.runs[run].start - s3_gap_length[run];
    end
  end

  logic                                  s4_valid;
  seg_op_t                               s4_op;
  seg_holder_t                           s4_entry;
  mode_e                                 s4_mode;
  hd_hold_status_e                       s4_status;
  logic                                  s4_fresh;
  logic                                  s4_owned;
  seg_run_t        [           RUNS-1:0] s4_runs;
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
      s4_op                <= s3_op;
      s4_entry             <= s3_entry;
      s4_mode              <= mode;
      s4_status            <= status;
      s4_fresh             <= fresh;
      s4_owned             <= s3_owned;
      s4_runs              <= shifted_runs;
      s4_taken             <= taken_runs;
      s4_new_index         <= (mode == MODE_NEW) ? RUN_W'(earlier_count) : touch_first;
      s4_link_valid        <= link_valid;
      s4_link_from         <= link_from;
      s4_record_next_valid <= record_next_valid;
      s4_record_next       <= record_next;
      s4_frame_chunks      <= s3_frame_chunks;
      s4_chunks            <= s3_chunks;
      s4_taken_chunks      <= (mode == MODE_DRAIN) ? s3_chunks : taken_chunks;
      s4_holding           <= (mode == MODE_TAKE) ? (run_count != ready_count) : s3_owned;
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
  assign recycled_take = held && s4_fresh && !(fresh_next < (HOLDER_BITS + 1)'(HOLDER_COUNT));
  assign target = (held && s4_fresh) ? new_holder : s4_op.holder;

  always_comb begin
    updated = s4_entry;
    updated.runs = s4_runs;
    if (held) begin
      if (s4_fresh) begin
        updated = '0;
        updated.valid = 1'b1;
        updated.runs[0] = s4_runs[s4_new_index];
        updated.runs[0].first = alloc_chunk;
        updated.runs[0].last = alloc_chunk;
      end else if (s4_mode == MODE_NEW) begin
        updated.runs[s4_new_index].first = alloc_chunk;
        updated.runs[s4_new_index].last  = alloc_chunk;
      end else if (s4_mode == MODE_FRONT) begin
        updated.runs[s4_new_index].first = alloc_chunk;
      end else if (s4_mode == MODE_BACK) begin
        updated.runs[s4_new_index].last = alloc_chunk;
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

  for (genvar holder = 0; holder < HOLDER_COUNT; holder++) begin : g_written
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        written[holder] <= 1'b0;
      end else if (table_write && table_write_address == HOLDER_BITS'(holder)) begin
        written[holder] <= 1'b1;
      end
    end
  end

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
          timestamp: s4_op.timestamp,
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

  // Read-back job
  assign read_valid = s4_valid && ((s4_mode == MODE_TAKE) || (s4_mode == MODE_DRAIN));
  assign read_job = '{
          deliver: (s4_mode == MODE_TAKE) || s4_deliver,
          holding: (s4_mode == MODE_TAKE) && s4_holding,
          engine: s4_op.engine,
          cell_index: s4_op.cell_index,
          point0: (s4_mode == MODE_TAKE) ? s4_op.seq : s4_op.scan_point,
          point1: (s4_mode == MODE_TAKE) ? s4_op.seq : s4_op.other_point,
          runs: s4_taken
      };

  // Responses
  assign hold_rsp_valid = (is_hold ? {{(ENGINES - 1) {1'b0}}, 1'b1} << s4_op.engine : '0);
  assign hold_rsp = '{cell_index: s4_op.cell_index, status: final_status, holder: target};

  logic is_flow;
  assign is_flow = s4_valid && (s4_op.op == OP_ADVANCE || s4_op.op == OP_EVICT ||
      s4_op.op == OP_RELEASE);
  assign flow_rsp_valid = is_flow ? {{(ENGINES - 1) {1'b0}}, 1'b1} << s4_op.engine : '0;

  always_comb begin
    flow_rsp.cell_index = s4_op.cell_index;
    flow_rsp.scan_end = s4_op.seq;
    flow_rsp.status = SEGRSP_NONE;
    flow_rsp.holding = s4_owned;
    if (s4_mode == MODE_TAKE) begin
      flow_rsp.status  = SEGRSP_RUN;
      flow_rsp.holding = s4_holding;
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
              slot: 32'(s4_entry.slot),
              count: 32'(s4_taken_chunks),
              flags: {15'd0, s4_entry.slot_valid},
              reason: {5'd0, s4_op.op},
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

  assign stage_valid = {s4_valid, s3_valid, s2_valid, s1_valid, s0_valid};
  assign stage_holder = {target, s3_op.holder, s2_op.holder, s1_op.holder, s0_op.holder};
  assign stage_holder_valid = {
    s4_op.holder_valid || held,
    s3_op.holder_valid,
    s2_op.holder_valid,
    s1_op.holder_valid,
    s0_op.holder_valid
  };

  // Statistics
  assign stats = '{
          held: held,
          held_drop: is_hold && final_status != HOLD_HELD && final_status != HOLD_UNCHECKED,
          unchecked: is_hold && final_status == HOLD_UNCHECKED,
          conflict: 1'b0,
          eviction: event_valid && s4_op.op != OP_RELEASE,
          copy_error: 1'b0
      };

endmodule
