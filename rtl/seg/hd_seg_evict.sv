// =============================================================================
// hd_seg_evict.sv: victim choice and eviction tasks
// =============================================================================

// An eviction takes one of 12 tags from the cycle its victim leaves the
// buckets to the drain of its holder. The victim's chunks count as free from
// then on, first by its bucket and from its mark by the holder entry, so
// victims are taken back to back until the deficit is covered or the tags
// run out. The chunks that the drain takes still count until as many chunks
// have been freed, because the read-back frees them only as their data
// arrives. A victim released or read back before its drain frees its chunks
// by that path, so they leave its count and wait with the drained chunks,
// and its drain takes none. A victim with a slot gets a task by slot. One
// without waits until the binder's note gives its entry the slot, or until
// its own flow empties it. A victim whose flow the task no longer finds, or
// one emptied while it waits for its slot, is cleaned up by an internal op
// that frees what it still holds without delivery.
module hd_seg_evict
  import hd_pkg::*;
  import hd_seg_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic          [          CHUNK_W:0]               free_count,
    input  logic          [          CHUNK_W:0]               watermark,
    input  logic                                              holders_full,
    input  logic                                              chunk_freed,
    // Buckets
    output logic                                              take_request,
    output logic          [        EVICT_W-1:0]               take_tag,
    input  logic                                              take_valid,
    input  logic          [        EVICT_W-1:0]               take_done_tag,
    input  logic          [       HOLDER_W-1:0]               take_holder,
    input  logic          [  HOLDER_BUCKET_W:0]               take_chunks,
    input  logic                                              any_holder,
    input  logic          [  HOLDER_BUCKET_W:0]               largest_chunks,
    // Holder pipeline
    output logic                                              op_valid,
    input  logic                                              op_ready,
    output seg_op_t                                           op,
    output logic          [      EVICTIONS-1:0][HOLDER_W-1:0] victim_holder,
    input  logic                                              mark_done,
    input  logic                                              mark_ok,
    input  logic          [        EVICT_W-1:0]               mark_tag,
    input  logic                                              mark_slot_valid,
    input  logic          [         SLOT_W-1:0]               mark_slot,
    input  logic          [      FLOW_ID_W-1:0]               mark_flow_id,
    input  logic          [HOLDER_CHUNKS_W-1:0]               mark_chunks,
    input  logic                                              evict_done,
    input  logic          [        EVICT_W-1:0]               evict_done_tag,
    input  logic          [HOLDER_CHUNKS_W-1:0]               evict_done_chunks,
    input  logic                                              victim_read,
    input  logic          [       HOLDER_W-1:0]               victim_read_holder,
    input  logic          [HOLDER_CHUNKS_W-1:0]               victim_read_chunks,
    input  logic                                              victim_emptied,
    input  logic                                              slot_given,
    input  logic          [       HOLDER_W-1:0]               slot_given_holder,
    input  logic          [         SLOT_W-1:0]               slot_given_slot,
    // Task by slot
    output logic                                              task_valid,
    input  logic                                              task_ready,
    output hd_slot_task_t                                     task_req,
    input  logic                                              done_valid,
    // Whether the flow is still active does not matter to an eviction
    /* verilator lint_off UNUSEDSIGNAL */
    input  hd_ctl_done_t                                      done,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [          EVICT_W:0]               active
);

  typedef struct packed {
    logic [SLOT_W-1:0]          slot;
    logic [FLOW_ID_W-1:0]       flow_id;
    logic [HOLDER_CHUNKS_W-1:0] chunks;
  } victim_t;

  localparam int TAG_CODES = 1 << EVICT_W;
  // A full holder table evicts only a holder of at least this many chunks
  localparam logic [HOLDER_BUCKET_W:0] TABLE_VICTIM_CHUNKS = (HOLDER_BUCKET_W + 1)'(64);

  logic    [      EVICTIONS-1:0]                    busy;
  logic    [      EVICTIONS-1:0]                    mark_due;
  logic    [      EVICTIONS-1:0]                    task_due;
  logic    [      EVICTIONS-1:0]                    cleanup_due;
  logic    [      EVICTIONS-1:0]                    slot_wait;
  victim_t [      TAG_CODES-1:0]                    victim;
  logic    [      TAG_CODES-1:0][     HOLDER_W-1:0] victim_row;
  logic    [      TAG_CODES-1:0][HOLDER_BUCKET_W:0] taken_chunks;
  logic    [          CHUNK_W:0]                    pending;
  logic    [          CHUNK_W:0]                    draining;
  logic    [          CHUNK_W:0]                    drained;

  logic    [        EVICT_W-1:0]                    free_tag;
  logic                                             tag_found;
  logic                                             short;
  logic                                             table_full;
  logic                                             op_held;
  logic                                             op_fire;
  logic                                             op_load;
  logic    [        EVICT_W-1:0]                    mark_pick;
  logic                                             mark_found;
  logic    [        EVICT_W-1:0]                    cleanup_tag;
  logic                                             cleanup_found;
  logic    [        EVICT_W-1:0]                    task_pick;
  logic                                             task_found;
  logic                                             task_held;
  logic    [        EVICT_W-1:0]                    task_held_tag;
  logic    [        EVICT_W-1:0]                    task_tag;
  logic                                             done_ours;
  logic    [        EVICT_W-1:0]                    done_tag;
  logic    [      EVICTIONS-1:0]                    marked;
  logic                                             read_valid;
  logic    [       HOLDER_W-1:0]                    read_holder;
  logic    [HOLDER_CHUNKS_W-1:0]                    read_count;
  logic                                             read_emptied;
  logic    [      EVICTIONS-1:0]                    read_match;
  logic    [        EVICT_W-1:0]                    read_tag;
  logic                                             read_found;
  logic    [HOLDER_CHUNKS_W-1:0]                    read_left;
  logic    [HOLDER_CHUNKS_W-1:0]                    read_counted;
  logic                                             given_valid;
  logic    [       HOLDER_W-1:0]                    given_holder;
  logic    [         SLOT_W-1:0]                    given_slot;
  logic    [      EVICTIONS-1:0]                    given_match;
  logic    [        EVICT_W-1:0]                    given_tag;
  logic                                             given_found;

  hd_prio_enc #(
      .N(EVICTIONS)
  ) u_free_tag (
      .request(~busy),
      .index  (free_tag),
      .found  (tag_found)
  );

  hd_prio_enc #(
      .N(EVICTIONS)
  ) u_mark (
      .request(mark_due),
      .index  (mark_pick),
      .found  (mark_found)
  );

  hd_prio_enc #(
      .N(EVICTIONS)
  ) u_cleanup (
      .request(cleanup_due),
      .index  (cleanup_tag),
      .found  (cleanup_found)
  );

  hd_prio_enc #(
      .N(EVICTIONS)
  ) u_task (
      .request(task_due),
      .index  (task_pick),
      .found  (task_found)
  );

  hd_prio_enc #(
      .N(EVICTIONS)
  ) u_read (
      .request(read_match),
      .index  (read_tag),
      .found  (read_found)
  );

  hd_prio_enc #(
      .N(EVICTIONS)
  ) u_given (
      .request(given_match),
      .index  (given_tag),
      .found  (given_found)
  );

  // ---------------------------------------------------------------------------
  // Victims
  // ---------------------------------------------------------------------------

  // Region below the watermark counting what the evictions in progress will
  // free, or a full holder table with no eviction in progress to free a
  // holder and a largest holder worth evicting
  assign short = (CHUNK_W + 3)'(free_count) + (CHUNK_W + 3)'(pending) +
      (CHUNK_W + 3)'(draining) < (CHUNK_W + 3)'(watermark);
  assign table_full = holders_full && busy == '0 && largest_chunks >= TABLE_VICTIM_CHUNKS;
  assign take_request = any_holder && tag_found && (short || table_full);
  assign take_tag = free_tag;

  // ---------------------------------------------------------------------------
  // Internal ops: a mark, else a clean-up
  // ---------------------------------------------------------------------------

  assign op_valid = op_held;
  assign op_fire = op_valid && op_ready;
  assign op_load = !op_held && (mark_found || cleanup_found);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_held <= 1'b0;
    end else if (op_fire) begin
      op_held <= 1'b0;
    end else if (op_load) begin
      op_held <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!op_held) begin
      op <= '0;
      op.holder_valid <= 1'b1;
      if (mark_found) begin
        op.op     <= OP_MARK;
        op.holder <= victim_row[mark_pick];
        op.tag    <= mark_pick;
      end else begin
        op.op      <= OP_CLEANUP;
        op.holder  <= victim_row[cleanup_tag];
        op.tag     <= cleanup_tag;
        op.flow_id <= victim[cleanup_tag].flow_id;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Victims read back by their flow
  // ---------------------------------------------------------------------------

  // A marked holder is the victim of one tag at a time, because it stays out
  // of the lists until it is emptied. The take is registered off S4.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= victim_read;
    end
  end

  always_ff @(posedge clk) begin
    read_holder  <= victim_read_holder;
    read_count   <= victim_read_chunks;
    read_emptied <= victim_emptied;
  end

  for (genvar tag = 0; tag < EVICTIONS; tag++) begin : g_read
    assign read_match[tag] = read_valid && marked[tag] && victim_row[tag] == read_holder;
  end

  // Chunks leaving the victim's count, all of them once it is emptied
  assign read_left = victim[read_tag].chunks;
  assign read_counted = (read_emptied || read_count > read_left) ? read_left : read_count;

  // ---------------------------------------------------------------------------
  // Slots given to victims that waited for one
  // ---------------------------------------------------------------------------

  // Registered off S4 like the victim reads. A holder waits on one tag at
  // most, because a marked holder stays out of the lists.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      given_valid <= 1'b0;
    end else begin
      given_valid <= slot_given;
    end
  end

  always_ff @(posedge clk) begin
    given_holder <= slot_given_holder;
    given_slot   <= slot_given_slot;
  end

  for (genvar tag = 0; tag < EVICTIONS; tag++) begin : g_given
    assign given_match[tag] = given_valid && slot_wait[tag] && victim_row[tag] == given_holder;
  end

  // Slot wait of the tag read back, selected within the tags in use
  logic read_slot_wait;

  always_comb begin
    read_slot_wait = 1'b0;
    for (int tag = 0; tag < EVICTIONS; tag++) begin
      if (read_tag == EVICT_W'(tag)) read_slot_wait = slot_wait[tag];
    end
  end

  // ---------------------------------------------------------------------------
  // Tags
  // ---------------------------------------------------------------------------

  assign done_ours  = done_valid && done.kind == TASK_EVICT;
  assign done_tag   = EVICT_W'(done.tag);

  // The offer stays on its tag until the flow table takes it, because a tag
  // of lower index can be marked meanwhile and would win the pick
  assign task_tag   = task_held ? task_held_tag : task_pick;
  assign task_valid = task_held || task_found;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      task_held <= 1'b0;
    end else begin
      task_held <= task_valid && !task_ready;
    end
  end

  always_ff @(posedge clk) begin
    task_held_tag <= task_tag;
  end

  assign task_req = '{
          kind: TASK_EVICT,
          slot: victim[task_tag].slot,
          flow_id: victim[task_tag].flow_id,
          tag: HANDLE_W'(task_tag)
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy        <= '0;
      mark_due    <= '0;
      task_due    <= '0;
      cleanup_due <= '0;
      slot_wait   <= '0;
      marked      <= '0;
      pending     <= '0;
    end else begin
      if (take_valid) begin
        busy[take_done_tag]     <= 1'b1;
        mark_due[take_done_tag] <= 1'b1;
      end
      if (op_load && mark_found) begin
        mark_due[mark_pick] <= 1'b0;
      end
      if (op_load && !mark_found) begin
        cleanup_due[cleanup_tag] <= 1'b0;
      end
      if (mark_done && !mark_ok) begin
        busy[mark_tag] <= 1'b0;
      end
      if (mark_done && mark_ok) begin
        task_due[mark_tag]  <= mark_slot_valid;
        slot_wait[mark_tag] <= !mark_slot_valid;
        marked[mark_tag]    <= 1'b1;
      end
      if (given_found) begin
        task_due[given_tag]  <= 1'b1;
        slot_wait[given_tag] <= 1'b0;
      end
      if (read_found && read_emptied) begin
        marked[read_tag] <= 1'b0;
      end
      // An emptied victim without a slot gets no note if its flow released
      // it, so its tag ends in a clean-up that finds nothing to drain
      if (read_found && read_emptied && read_slot_wait &&
          !(given_found && given_tag == read_tag)) begin
        cleanup_due[read_tag] <= 1'b1;
        slot_wait[read_tag]   <= 1'b0;
      end
      if (task_valid && task_ready) begin
        task_due[task_tag] <= 1'b0;
      end
      if (done_ours && !done.found) begin
        cleanup_due[done_tag] <= 1'b1;
      end
      if (evict_done) begin
        busy[evict_done_tag]   <= 1'b0;
        marked[evict_done_tag] <= 1'b0;
      end
      pending <= pending + (take_valid ? (CHUNK_W + 1)'(take_chunks) : '0) +
          ((mark_done && mark_ok) ? (CHUNK_W + 1)'(mark_chunks) : '0) -
          (mark_done ? (CHUNK_W + 1)'(taken_chunks[mark_tag]) : '0) -
          (evict_done ? (CHUNK_W + 1)'(victim[evict_done_tag].chunks) : '0) -
          (read_found ? (CHUNK_W + 1)'(read_counted) : '0);
    end
  end

  // Chunks of drained victims not yet freed
  assign drained = draining + (evict_done ? (CHUNK_W + 1)'(evict_done_chunks) : '0) +
      (read_found ? (CHUNK_W + 1)'(read_count) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      draining <= '0;
    end else begin
      draining <= drained - (CHUNK_W + 1)'(chunk_freed && drained != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (take_valid) begin
      victim_row[take_done_tag]   <= take_holder;
      taken_chunks[take_done_tag] <= take_chunks;
    end
    if (mark_done && mark_ok) begin
      victim[mark_tag] <= '{slot: mark_slot, flow_id: mark_flow_id, chunks: mark_chunks};
    end
    if (read_found) begin
      victim[read_tag].chunks <= read_left - read_counted;
    end
    if (given_found) begin
      victim[given_tag].slot <= given_slot;
    end
  end

  // Rows past the twelfth tag are never written or chosen
  assign victim_holder = victim_row[EVICTIONS-1:0];

  always_comb begin
    active = '0;
    for (int tag = 0; tag < EVICTIONS; tag++) begin
      active = active + (EVICT_W + 1)'(busy[tag]);
    end
  end

endmodule
