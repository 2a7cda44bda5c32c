// =============================================================================
// hd_seg_commit.sv: holder pipeline entry write and outputs, S4
// =============================================================================

// S4 takes the new frame's first chunk and a holder for the op that S3
// decided, writes the entry and raises every output of the op in the same
// cycle.
module hd_seg_commit
  import hd_pkg::*;
  import hd_seg_pkg::*;
#(
    parameter int HOLDER_BITS = HOLDER_W
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic             [         TIME_W-1:0] time_ns,
    // Ops from S3
    input  logic                                   decided_valid,
    input  seg_decided_t                           decided,
    output logic                                   late_valid,
    output logic             [       HOLDER_W-1:0] late_holder,
    output logic                                   late_holder_valid,
    output logic                                   compare_room,
    output logic             [          CHUNK_W:0] promised,
    // Holder RAM write
    output logic                                   table_write,
    output logic             [    HOLDER_BITS-1:0] table_write_address,
    output seg_holder_t                            table_write_data,
    // Responses
    output logic             [        ENGINES-1:0] hold_rsp_valid,
    output hd_hold_rsp_t                           hold_rsp,
    output logic             [        ENGINES-1:0] flow_rsp_valid,
    output hd_seg_flow_rsp_t                       flow_rsp,
    // First chunk of a held frame
    input  logic                                   alloc_valid,
    input  logic             [        CHUNK_W-1:0] alloc_chunk,
    output logic                                   alloc_take,
    input  logic                                   copy_take,
    // Outputs
    output logic                                   copy_valid,
    output seg_copy_t                              copy_job,
    output logic                                   move_valid,
    output seg_move_t                              move,
    output logic                                   read_valid,
    output seg_read_t                              read_job,
    output logic                                   record_write,
    output logic             [        CHUNK_W-1:0] record_chunk,
    output seg_frame_t                             record,
    output logic                                   next_write,
    output logic             [        CHUNK_W-1:0] next_chunk,
    output logic             [        CHUNK_W-1:0] next_frame,
    output logic                                   event_valid,
    output hd_event_t                              event_rec,
    output logic                                   mark_done,
    output logic                                   mark_ok,
    output logic             [        EVICT_W-1:0] mark_tag,
    output logic                                   mark_slot_valid,
    output logic             [         SLOT_W-1:0] mark_slot,
    output logic             [      FLOW_ID_W-1:0] mark_flow_id,
    output logic             [HOLDER_CHUNKS_W-1:0] mark_chunks,
    output logic                                   evict_done,
    output logic             [        EVICT_W-1:0] evict_done_tag,
    output logic                                   victim_read,
    output logic             [       HOLDER_W-1:0] victim_read_holder,
    output logic             [HOLDER_CHUNKS_W-1:0] victim_read_chunks,
    output logic                                   victim_emptied,
    output logic                                   slot_given,
    output logic             [       HOLDER_W-1:0] slot_given_holder,
    output logic             [         SLOT_W-1:0] slot_given_slot,
    output logic                                   holders_full,
    output hd_seg_stat_t                           stats
);

  localparam int HOLDER_COUNT = 1 << HOLDER_BITS;
  // Compares waiting for their outcome, with room for the ops in flight
  localparam int COMPARE_ROOM = COMPARE_QUEUE - 7;
  localparam int COMPARE_COUNT_W = $clog2(COMPARE_QUEUE + 1);

  logic            [COMPARE_COUNT_W-1:0] compares;

  logic                                  s4_valid;
  // The queue room flag of a hold is used in S3 alone
  /* verilator lint_off UNUSEDSIGNAL */
  seg_op_t                               s4_op;
  /* verilator lint_on UNUSEDSIGNAL */
  seg_holder_t                           s4_entry;
  seg_mode_e                             s4_mode;
  hd_hold_status_e                       s4_status;
  logic                                  s4_fresh;
  logic                                  s4_owned;
  seg_run_t        [           RUNS-1:0] s4_runs;
  seg_run_t                              s4_joined;
  seg_run_t        [           RUNS-1:0] s4_taken;
  logic            [          RUN_W-1:0] s4_new_index;
  logic                                  s4_link_valid;
  logic            [        CHUNK_W-1:0] s4_link_from;
  logic                                  s4_link_target_valid;
  logic            [        CHUNK_W-1:0] s4_link_target;
  logic                                  s4_record_next_valid;
  logic            [        CHUNK_W-1:0] s4_record_next;
  logic            [ FRAME_CHUNKS_W-1:0] s4_frame_chunks;
  logic            [HOLDER_CHUNKS_W-1:0] s4_chunks;
  logic            [HOLDER_CHUNKS_W-1:0] s4_taken_chunks;
  logic                                  s4_holding;
  logic                                  s4_deliver;
  hd_skip_range_t  [           RUNS-1:0] s4_skipped;

  assign s4_valid             = decided_valid;
  assign s4_op                = decided.op;
  assign s4_entry             = decided.entry;
  assign s4_mode              = decided.mode;
  assign s4_status            = decided.status;
  assign s4_fresh             = decided.fresh;
  assign s4_owned             = decided.owned;
  assign s4_runs              = decided.runs;
  assign s4_joined            = decided.joined;
  assign s4_taken             = decided.taken;
  assign s4_new_index         = decided.new_index;
  assign s4_link_valid        = decided.link_valid;
  assign s4_link_from         = decided.link_from;
  assign s4_link_target_valid = decided.link_target_valid;
  assign s4_link_target       = decided.link_target;
  assign s4_record_next_valid = decided.record_next_valid;
  assign s4_record_next       = decided.record_next;
  assign s4_frame_chunks      = decided.frame_chunks;
  assign s4_chunks            = decided.chunks;
  assign s4_taken_chunks      = decided.taken_chunks;
  assign s4_holding           = decided.holding;
  assign s4_deliver           = decided.deliver;
  assign s4_skipped           = decided.skipped;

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
  logic                                  listed_before;
  logic                                  listed_after;
  logic                                  slot_note;

  assign holder_available = (fresh_next < (HOLDER_BITS + 1)'(HOLDER_COUNT)) || recycled_valid;
  assign new_holder = (fresh_next < (HOLDER_BITS + 1)'(HOLDER_COUNT)) ? HOLDER_W'(fresh_next) :
      recycled;
  assign holders_full = !holder_available;
  // A hold that leaves for a walk is answered when it comes back
  assign is_hold = s4_valid && s4_op.op == OP_HOLD && s4_mode != MODE_WALK;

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

  // A hold in the cell of its flow's insert has no slot yet, and the
  // binder's note brings it once the insert is taken. A hold without a slot
  // keeps the entry's, and a note fills only an entry still without one,
  // because a hold's slot is the newer after a relocation.
  assign slot_note = s4_valid && s4_op.op == OP_SLOT && s4_owned && !s4_entry.slot_valid;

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
        if (s4_mode == MODE_NEW || s4_mode == MODE_FRONT || s4_mode == MODE_SPAN) begin
          updated.runs[s4_new_index].first = alloc_chunk;
        end
        if (s4_mode == MODE_NEW || s4_mode == MODE_BACK) begin
          updated.runs[s4_new_index].last = alloc_chunk;
        end
      end
      if (s4_op.slot_valid) begin
        updated.slot_valid = 1'b1;
        updated.slot = s4_op.slot;
      end
      updated.flow_id = s4_op.flow_id;
    end
    if (slot_note) begin
      updated.slot_valid = 1'b1;
      updated.slot = s4_op.slot;
    end
    if (s4_mode == MODE_MARK) begin
      updated.evicting = 1'b1;
    end
    if (s4_mode == MODE_DRAIN || (s4_mode == MODE_TAKE && !s4_holding)) begin
      updated = '0;
    end
  end

  assign table_write = s4_valid && (held || slot_note || s4_mode == MODE_TAKE ||
      s4_mode == MODE_DRAIN || s4_mode == MODE_MARK);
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

  // Bucket of the holder before and after
  always_comb begin
    chunks_after = s4_chunks;
    if (held) begin
      chunks_after = (s4_fresh ? '0 : s4_chunks) + HOLDER_CHUNKS_W'(s4_frame_chunks);
    end else if (s4_mode == MODE_TAKE || s4_mode == MODE_DRAIN) begin
      chunks_after = s4_chunks - s4_taken_chunks;
    end
  end

  assign listed_before = s4_owned && !s4_entry.evicting && !(held && s4_fresh);
  assign listed_after = !updated.evicting && updated.valid;

  assign move_valid = s4_valid && (held || s4_mode == MODE_TAKE || s4_mode == MODE_DRAIN ||
      s4_mode == MODE_MARK) && ((listed_before != listed_after) ||
      (listed_before && bucket_of(s4_chunks) != bucket_of(chunks_after)));
  assign move = '{
          holder: target,
          old_valid: listed_before,
          old_bucket: bucket_of(s4_chunks),
          new_valid: listed_after,
          new_bucket: bucket_of(chunks_after)
      };

  // Frame record and links
  assign record_write = held;
  assign record_chunk = alloc_chunk;
  // A frame placed in front of a run gives its next frame in the next-frame
  // RAM, so that a frame inserted behind it later can take its place there
  logic front_next;

  assign front_next = s4_mode == MODE_FRONT;
  // The rank, the frame's arrival order in its run, is the count of frames
  // that the joined run held before it
  assign record = '{
          next_valid: s4_record_next_valid && !front_next,
          next: s4_record_next,
          seq: s4_op.seq[RUN_OFFSET_W-1:0],
          length: s4_op.length,
          fin: s4_op.fin,
          frame_len: s4_op.frame_len,
          payload_offset: s4_op.payload_offset,
          tcp_flags: s4_op.tcp_flags,
          arrival: s4_op.timestamp[ARRIVAL_W-1:0],
          rank: s4_joined.frames - 1'b1
      };
  assign next_write = held && (s4_link_valid || front_next);
  assign next_chunk = front_next ? alloc_chunk : s4_link_from;
  assign next_frame = front_next ? s4_record_next : (s4_link_target_valid ? s4_link_target :
      alloc_chunk);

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
          valid: run_valid(s4_taken[run].frames),
          dir: s4_taken[run].dir,
          start: s4_taken[run].start,
          first: s4_taken[run].first,
          last: s4_taken[run].last
      };
    end
  end
  assign read_valid = s4_valid && (s4_mode == MODE_TAKE || s4_mode == MODE_DRAIN || is_compare);
  assign read_job = '{
          deliver: (s4_mode == MODE_TAKE) || s4_deliver || is_compare,
          compare: is_compare,
          holding: (s4_mode == MODE_TAKE) && s4_holding,
          engine: s4_op.engine,
          cell_index: s4_op.cell_index,
          holder: s4_op.holder,
          flow_id: s4_op.flow_id,
          slot_valid: s4_entry.slot_valid,
          slot: s4_entry.slot,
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
  assign is_flow = s4_valid && !is_compare && (s4_op.op == OP_ADVANCE || s4_op.op == OP_EVICT ||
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

  // Eviction event, unused ranges zero
  hd_evict_body_t body;
  always_comb begin
    body = '0;
    for (int run = 0; run < RUNS; run++) begin
      if (s4_skipped[run].valid) begin
        body.ranges[run] = s4_skipped[run];
      end
    end
  end

  assign event_valid = s4_valid && s4_mode == MODE_DRAIN;
  assign event_rec = '{
          hdr: '{
              time_ns: time_ns,
              flow_id: s4_entry.flow_id,
              slot: s4_entry.slot_valid ? 32'(s4_entry.slot) : '1,
              count: 32'(s4_taken_chunks),
              flags: '0,
              reason: 8'(s4_op.op),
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

  // Slot of a marked victim that had none at its mark
  assign slot_given = slot_note && s4_entry.evicting;
  assign slot_given_holder = s4_op.holder;
  assign slot_given_slot = s4_op.slot;
  assign evict_done_tag = s4_op.tag;

  // Chunks of a marked victim that an advance or a release reads back
  // before its own drain
  assign victim_read = s4_valid && s4_owned && s4_entry.evicting &&
      (s4_mode == MODE_TAKE || (s4_mode == MODE_DRAIN && s4_op.op == OP_RELEASE));
  assign victim_read_holder = s4_op.holder;
  assign victim_read_chunks = s4_taken_chunks;
  assign victim_emptied = s4_mode == MODE_DRAIN || !s4_holding;

  // ---------------------------------------------------------------------------
  // Stage holders for the hazard check
  // ---------------------------------------------------------------------------

  assign late_valid = s4_valid;
  assign late_holder = target;
  assign late_holder_valid = s4_op.holder_valid || held;

  // Statistics
  assign stats = '{
          held: held,
          held_drop: is_hold && final_status != HOLD_HELD && final_status != HOLD_UNCHECKED,
          unchecked: is_hold && final_status == HOLD_UNCHECKED,
          conflict: s4_valid && s4_op.op == OP_REFUSE,
          eviction: event_valid && s4_op.op != OP_RELEASE,
          copy_error: 1'b0,
          frame_drop: 1'b0
      };

endmodule
