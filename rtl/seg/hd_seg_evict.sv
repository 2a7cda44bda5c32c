// =============================================================================
// hd_seg_evict.sv: victim choice and eviction tasks
// =============================================================================

// An eviction takes one of 12 tags from the victim's mark to the drain of
// its holder. Victims are found and marked one at a time, which bounds the
// start rate but not the number in progress. A victim with a slot gets a
// task by slot; one without, or whose flow the task no longer finds, is
// cleaned up by an internal op that frees its frames without delivery.
module hd_seg_evict
  import hd_pkg::*;
  import hd_seg_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic          [          CHUNK_W:0]               free_count,
    input  logic          [          CHUNK_W:0]               watermark,
    input  logic                                              holders_full,
    // Classes
    output logic                                              find_request,
    input  logic                                              find_valid,
    input  logic          [       HOLDER_W-1:0]               find_holder,
    input  logic                                              any_holder,
    input  logic          [ HOLDER_CLASS_W-1:0]               largest_class,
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

  logic    [EVICTIONS-1:0]               busy;
  logic    [EVICTIONS-1:0]               task_due;
  logic    [EVICTIONS-1:0]               cleanup_due;
  victim_t [TAG_CODES-1:0]               victim;
  logic    [TAG_CODES-1:0][HOLDER_W-1:0] victim_row;
  logic    [    CHUNK_W:0]               pending;

  logic                                  marking;
  logic    [  EVICT_W-1:0]               free_tag;
  logic                                  tag_found;
  logic                                  want;
  logic                                  op_held;
  logic                                  op_fire;
  logic    [  EVICT_W-1:0]               cleanup_tag;
  logic                                  cleanup_found;
  logic    [  EVICT_W-1:0]               task_tag;
  logic                                  task_found;
  logic                                  done_ours;
  logic    [  EVICT_W-1:0]               done_tag;

  hd_prio_enc #(
      .N(EVICTIONS)
  ) u_free_tag (
      .request(~busy),
      .index  (free_tag),
      .found  (tag_found)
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
      .index  (task_tag),
      .found  (task_found)
  );

  // Region below the watermark counting what evictions in progress will
  // free, or a full holder table whose largest holder is worth evicting
  assign want = any_holder && tag_found && (((CHUNK_W + 2)'(free_count) + (CHUNK_W + 2)'(pending) <
      (CHUNK_W + 2)'(watermark)) || (holders_full && largest_class != '0));
  assign find_request = want && !marking && !op_held;

  // ---------------------------------------------------------------------------
  // Internal ops: a mark, else a clean-up
  // ---------------------------------------------------------------------------

  assign op_valid = op_held;
  assign op_fire = op_valid && op_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_held <= 1'b0;
      marking <= 1'b0;
    end else begin
      if (op_fire) begin
        op_held <= 1'b0;
      end else if (!op_held && find_valid && find_request) begin
        op_held <= 1'b1;
        marking <= 1'b1;
      end else if (!op_held && cleanup_found) begin
        op_held <= 1'b1;
      end
      if (mark_done) begin
        marking <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!op_held) begin
      op <= '0;
      if (find_valid && find_request) begin
        op.op           <= OP_MARK;
        op.holder_valid <= 1'b1;
        op.holder       <= find_holder;
        op.tag          <= free_tag;
      end else begin
        op.op           <= OP_CLEANUP;
        op.holder_valid <= 1'b1;
        op.holder       <= victim_row[cleanup_tag];
        op.tag          <= cleanup_tag;
        op.flow_id      <= victim[cleanup_tag].flow_id;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tags
  // ---------------------------------------------------------------------------

  assign done_ours = done_valid && done.kind == TASK_EVICT;
  assign done_tag = EVICT_W'(done.tag);

  assign task_valid = task_found;
  assign task_req = '{
          kind: TASK_EVICT,
          slot: victim[task_tag].slot,
          flow_id: victim[task_tag].flow_id,
          tag: HANDLE_W'(task_tag)
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy        <= '0;
      task_due    <= '0;
      cleanup_due <= '0;
      pending     <= '0;
    end else begin
      // A tag is taken when its mark is sent
      if (op_fire && op.op == OP_MARK) begin
        busy[op.tag] <= 1'b1;
      end
      if (mark_done && !mark_ok) begin
        busy[mark_tag] <= 1'b0;
      end
      if (mark_done && mark_ok) begin
        task_due[mark_tag]    <= mark_slot_valid;
        cleanup_due[mark_tag] <= !mark_slot_valid;
      end
      if (task_valid && task_ready) begin
        task_due[task_tag] <= 1'b0;
      end
      if (done_ours && !done.found) begin
        cleanup_due[done_tag] <= 1'b1;
      end
      if (op_fire && op.op == OP_CLEANUP) begin
        cleanup_due[op.tag] <= 1'b0;
      end
      if (evict_done) begin
        busy[evict_done_tag] <= 1'b0;
      end
      pending <= pending + ((mark_done && mark_ok) ? (CHUNK_W + 1)'(mark_chunks) : '0) -
          (evict_done ? (CHUNK_W + 1)'(victim[evict_done_tag].chunks) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (op_fire && op.op == OP_MARK) begin
      victim_row[op.tag] <= op.holder;
    end
    if (mark_done && mark_ok) begin
      victim[mark_tag] <= '{slot: mark_slot, flow_id: mark_flow_id, chunks: mark_chunks};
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
