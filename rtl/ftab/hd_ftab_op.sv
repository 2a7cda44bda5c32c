// =============================================================================
// hd_ftab_op.sv: slot-changing write-back pipeline
// =============================================================================

// Write-backs are taken one every two cycles and answered by ID as they
// finish. An insert reads its fingerprints as it enters the queue, or is
// refused when the queue stays full. At the head, writes made since that read
// are applied from the history, and the insert takes a free candidate slot
// that no insert ahead of it has taken or holds. An insert whose candidates
// hold its own fingerprint reads their key lines in hd_ftab_own, and one that
// finds no free slot is handed to a mover (hd_ftab_slow), while the queue
// goes on. An operation on a bucket that a mover holds leaves the head for a
// place aside, and the operations behind it go on.
module hd_ftab_op #(
    parameter  int HALF_SET_BITS = 13,
    parameter  int LOCKS         = hd_ftab_pkg::MOVER_LOCKS * hd_ftab_pkg::MOVERS,
    localparam int BBU           = hd_pkg::BUCKET_BITS
) (
    input  logic                                                                 clk,
    input  logic                                                                 rst_n,
    input  logic                          [hd_pkg::HBM_LINE_ADDR_W-1:0]          table_line_base,
    input  logic                                                                 hold,
    output logic                                                                 idle,
    // write-backs
    input  logic                                                                 wb_valid,
    output logic                                                                 wb_ready,
    input  hd_pkg::hd_ftab_wb_t                                                  wb_req,
    output logic                                                                 rsp_valid,
    output hd_pkg::hd_ftab_wb_rsp_t                                              rsp,
    // fingerprints
    output logic                                                                 fp_read_valid,
    input  logic                                                                 fp_read_ready,
    output logic                          [                    BBU-1:0]          fp_read_bucket_a,
    output logic                          [                    BBU-1:0]          fp_read_bucket_b,
    output logic                          [hd_ftab_pkg::OP_FP_ID_W-1:0]          fp_read_id,
    input  logic                                                                 fp_result_valid,
    input  logic                          [hd_ftab_pkg::OP_FP_ID_W-1:0]          fp_result_id,
    input  logic                          [                        7:0]          fp_result_a,
    input  logic                          [                        7:0]          fp_result_b,
    output logic                                                                 fp_write_valid,
    output logic                          [                      BBU:0]          fp_write_slot,
    output logic                          [           hd_pkg::FP_W-1:0]          fp_write_fp,
    // table port
    output logic                                                                 mem_req_valid,
    input  logic                                                                 mem_req_ready,
    output hd_pkg::hd_mem_req_t                                                  mem_req,
    input  logic                                                                 mem_rsp_valid,
    input  hd_pkg::hd_mem_rsp_t                                                  mem_rsp,
    // half-open table
    output logic                                                                 half_valid,
    input  logic                                                                 half_ready,
    output hd_ftab_pkg::ftab_half_op_e                                           half_kind,
    output logic                          [          HALF_SET_BITS-1:0]          half_set,
    output hd_ftab_pkg::ftab_half_entry_t                                        half_entry,
    // relocation locks and residency
    output logic                          [                  LOCKS-1:0]          lock_valid,
    output logic                          [                  LOCKS-1:0][BBU-1:0] lock_bucket,
    output logic                          [                    BBU-1:0]          query_bucket,
    input  logic                                                                 query_busy,
    output logic                          [         hd_pkg::SLOT_W-1:0]          resid_slot,
    input  logic                                                                 resid_busy,
    // result per cell
    output logic                                                                 cell_update,
    // slot notices
    output logic                                                                 note_valid,
    input  logic                                                                 note_ready,
    output hd_pkg::hd_slot_note_t                                                note,
    input  logic                          [  hd_pkg::TIMER_STAMP_W-1:0]          note_stamp,
    // table full
    output logic                                                                 event_valid,
    input  logic                                                                 event_ready,
    output hd_pkg::hd_event_t                                                    event_rec,
    // statistics
    output logic                                                                 stat_insert,
    output logic                                                                 stat_remove,
    output logic                                                                 stat_table_full,
    output logic                                                                 stat_refused
);
  import hd_pkg::*;
  import hd_ftab_pkg::*;

  localparam int QUEUE = 8;
  localparam int COUNT_W = $clog2(QUEUE + 1);
  // Between an insert's read and the head taking its result each operation
  // ahead of it, in the queue or aside, can write, one fingerprint for a plain
  // or own-key insert or a delete and up to five for a relocation, as can
  // those already in the work stage, the own-key places and the movers:
  // (7 + 4) x 5 + 1 + 8 + 16 x 5 = 144
  localparam int HISTORY = 144;
  localparam int STAMP_W = 9;
  // The timer wheel arms one notice in several cycles after a burst, so the
  // notices wait here rather than hold up the key-line writes
  localparam int NOTE_DEPTH = 64;
  localparam int NOTE_COUNT_W = $clog2(NOTE_DEPTH + 1);
  localparam int REFUSE_WAIT = 3;
  localparam int RELOCATION_WAIT = 1023;
  localparam int REFUSE_WAIT_W = $clog2(RELOCATION_WAIT + 1);
  localparam int OWN_ENTRIES = 8;
  localparam int ANSWERS = OWN_ENTRIES + MOVERS;
  localparam int ANSWER_W = $clog2(ANSWERS);
  localparam int REFUSALS = 4;
  localparam int PLACES = 4;
  localparam int PLACE_W = $clog2(PLACES);

  typedef struct packed {
    hd_ftab_wb_t        op;
    logic [STAMP_W-1:0] stamp;
  } queued_t;

  function automatic logic [SLOT_W-1:0] slot_of(logic [BBU-1:0] bucket, logic bit_index);
    logic [SLOT_W-1:0] slot;
    slot = '0;
    slot[BBU:0] = {bucket, bit_index};
    return slot;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BBU-1:0] bucket_of(logic [SLOT_W-1:0] slot);
    return slot[BBU:1];
  endfunction

  function automatic logic [1:0] index_of(logic [3:0] one_hot);
    return {one_hot[3] || one_hot[2], one_hot[3] || one_hot[1]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [CANDIDATES-1:0] lowest(logic [CANDIDATES-1:0] mask);
    return mask & (~mask + CANDIDATES'(1));
  endfunction

  // ---------------------------------------------------------------------------
  // Shared nets
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    PORT_WORK,
    PORT_OWN,
    PORT_MOVER
  } port_owner_e;

  logic                            finish_room;
  logic                            relocation_ahead;
  logic        [      STAMP_W-1:0] write_count;
  logic                            fast_fp_write;
  logic        [            BBU:0] fast_fp_slot;
  logic        [         FP_W-1:0] fast_fp;
  logic                            history_write;
  logic        [            BBU:0] history_slot_in;
  logic        [         FP_W-1:0] history_fp_in;
  logic        [ NOTE_COUNT_W-1:0] note_count;
  logic                            note_room;
  logic                            fp_read_ready_fast;
  port_owner_e                     port_owner;


  // ---------------------------------------------------------------------------
  // Front register: fingerprint read or refusal of an insert
  // ---------------------------------------------------------------------------

  logic                            front_valid;
  hd_ftab_wb_t                     front;
  logic                            front_insert;
  logic                            front_room;
  logic                            front_fp_read;
  logic                            front_move;
  logic                            front_refuse;
  logic        [REFUSE_WAIT_W-1:0] full_wait;
  logic                            taken_last;
  logic                            queue_ready;
  logic                            refusal_ready;
  queued_t                         queue_in;

  assign front_insert = front.op == WB_INSERT;
  assign front_room = front_valid && queue_ready;
  assign front_fp_read = front_room && front_insert;
  assign front_move = front_room && (!front_insert || fp_read_ready_fast);

  // An insert is refused once the queue has been full for REFUSE_WAIT
  // cycles, so the port keeps the packet rate even while it refuses. While
  // the head waits for a mover or for a bucket that a mover holds, the wait is
  // RELOCATION_WAIT, longer than four moves take, so that a relocation under
  // light load refuses nothing.
  assign front_refuse = front_valid && front_insert && !queue_ready && refusal_ready &&
      (relocation_ahead ? (full_wait == REFUSE_WAIT_W'(RELOCATION_WAIT)) :
                          (full_wait >= REFUSE_WAIT_W'(REFUSE_WAIT)));

  // One write-back every two cycles, so lookups keep half the fingerprint port
  assign wb_ready = rst_n && !hold && !taken_last && (!front_valid || front_move || front_refuse);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      front_valid <= 1'b0;
      full_wait   <= '0;
      taken_last  <= 1'b0;
    end else begin
      taken_last <= wb_valid && wb_ready;
      if (queue_ready) begin
        full_wait <= '0;
      end else if (full_wait != REFUSE_WAIT_W'(RELOCATION_WAIT)) begin
        full_wait <= full_wait + 1'b1;
      end
      if (wb_valid && wb_ready) begin
        front_valid <= 1'b1;
      end else if (front_move || front_refuse) begin
        front_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wb_valid && wb_ready) begin
      front <= wb_req;
    end
  end

  assign queue_in.op    = front;
  assign queue_in.stamp = write_count;

  // ---------------------------------------------------------------------------
  // Queue and fingerprint results
  // ---------------------------------------------------------------------------

  logic                        head_valid;
  queued_t                     head;
  logic                        head_pop;
  logic                        head_load;
  logic                        head_from_next;
  logic                        head_from_aside;
  logic                        next_load;
  logic                        queue_out_valid;
  queued_t                     queue_out;

  // Inserts are counted by their results, so the queue's own count is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [$clog2(QUEUE)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        result_valid;
  logic    [             15:0] result;
  logic                        result_pop;

  // One result per queued insert at most
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        result_in_ready;
  logic    [      COUNT_W-1:0] result_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // The head of the queue and the register ahead of it are registers of
  // their own, so the queue holds two entries fewer
  hd_fifo #(
      .WIDTH($bits(queued_t)),
      .DEPTH(QUEUE - 2)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (front_move),
      .in_ready (queue_ready),
      .in_data  (queue_in),
      .out_valid(queue_out_valid),
      .out_ready(next_load),
      .out_data (queue_out),
      .count    (queue_count)
  );

  hd_fifo #(
      .WIDTH(16),
      .DEPTH(QUEUE + 1)
  ) u_results (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fp_result_valid && (fp_result_id == '0)),
      .in_ready (result_in_ready),
      .in_data  ({fp_result_a, fp_result_b}),
      .out_valid(result_valid),
      .out_ready(result_pop),
      .out_data (result),
      .count    (result_count)
  );

  // ---------------------------------------------------------------------------
  // Fingerprint write history
  // ---------------------------------------------------------------------------

  logic [HISTORY-1:0][SLOT_W-1:0] history_slot;
  logic [HISTORY-1:0][  FP_W-1:0] history_fp;
  logic [HISTORY-1:0]             history_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_count   <= '0;
      history_valid <= '0;
    end else if (history_write) begin
      write_count   <= write_count + STAMP_W'(1);
      history_valid <= {history_valid[HISTORY-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (history_write) begin
      history_slot <= {history_slot[HISTORY-2:0], SLOT_W'(history_slot_in)};
      history_fp   <= {history_fp[HISTORY-2:0], history_fp_in};
    end
  end

  // ---------------------------------------------------------------------------
  // Decision at the head of the queue
  // ---------------------------------------------------------------------------

  logic                                                      head_insert;
  logic                                                      head_ready;
  logic                                                      head_locked;
  logic        [      LOCKS-1:0]                             head_locks;
  logic                                                      head_aside;
  logic                                                      head_returned;
  logic        [    PLACE_W-1:0]                             head_place;
  logic                                                      behind_aside;
  logic                                                      queue_room;
  logic        [        BBU-1:0]                             head_bucket1;
  logic        [        BBU-1:0]                             head_bucket2;
  logic        [ CANDIDATES-1:0][    SLOT_W-1:0]             candidate_slot;
  logic        [ CANDIDATES-1:0][      FP_W-1:0]             candidate_fp;
  logic        [ CANDIDATES-1:0]                             own_mask;
  logic        [ CANDIDATES-1:0]                             free_mask;
  logic                                                      head_fast;
  logic                                                      head_own;
  logic                                                      own_load;
  logic                                                      own_load_ready;
  logic                                                      own_empty;
  logic        [OWN_ENTRIES-1:0]                             own_held_valid;
  logic        [OWN_ENTRIES-1:0][    SLOT_W-1:0]             own_held_slot;
  logic        [OWN_ENTRIES-1:0][CANDIDATES-1:0][SLOT_W-1:0] own_held_candidates;
  logic                                                      own_done_valid;
  logic                                                      own_take;
  logic                                                      own_retry_valid;
  logic                                                      own_retry_locked;
  logic                                                      own_retry;
  hd_ftab_wb_t                                               own_retry_op;
  logic                                                      head_mover_start;
  hd_ftab_wb_t                                               own_done_op;
  logic        [     SLOT_W-1:0]                             own_done_slot;
  logic        [     SLOT_W-1:0]                             head_target;
  logic                                                      work_free;
  logic                                                      work_load;
  logic                                                      mover_start;
  logic                                                      mover_free;

  // Places aside
  logic        [     PLACES-1:0]                             aside_valid;
  queued_t                                                   aside_entry         [PLACES];
  logic        [     PLACES-1:0][CANDIDATES-1:0][  FP_W-1:0] aside_fp;
  logic        [     PLACES-1:0][CANDIDATES-1:0][  FP_W-1:0] aside_fp_now;
  logic        [     PLACES-1:0][     LOCKS-1:0]             aside_locks;
  logic        [     PLACES-1:0][    PLACES-1:0]             aside_after;
  logic        [     PLACES-1:0]                             aside_ready;
  logic        [     PLACES-1:0]                             aside_eligible;
  logic        [     PLACES-1:0]                             aside_in_head;
  logic        [     PLACES-1:0]                             head_share;
  logic        [    PLACE_W-1:0]                             aside_pick;
  logic                                                      aside_found;
  logic        [    PLACE_W-1:0]                             aside_free;
  logic        [    PLACE_W-1:0]                             aside_place;


  // An insert in the work stage has its slot but not yet its fingerprint
  logic                                                      work_valid;
  hd_ftab_wb_t                                               work;
  logic        [     SLOT_W-1:0]                             work_target;
  logic                                                      work_reserves;

  assign head_bucket1 = head.op.bucket1[BBU-1:0];
  assign head_bucket2 = head.op.bucket2[BBU-1:0];
  assign head_insert = head_valid && (head.op.op == WB_INSERT);

  assign candidate_slot[0] = slot_of(head_bucket1, 1'b0);
  assign candidate_slot[1] = slot_of(head_bucket1, 1'b1);
  assign candidate_slot[2] = slot_of(head_bucket2, 1'b0);
  assign candidate_slot[3] = slot_of(head_bucket2, 1'b1);

  function automatic logic shares_bucket(logic [BBU-1:0] first1, logic [BBU-1:0] first2,
                                         logic [BBU-1:0] second1, logic [BBU-1:0] second2);
    return (first1 == second1) || (first1 == second2) || (first2 == second1) || (first2 == second2);
  endfunction

  // ---------------------------------------------------------------------------
  // Head and the register ahead of it, with their fingerprints
  // ---------------------------------------------------------------------------

  // The register ahead of the head takes its insert's fingerprint result,
  // brings it up to date from the history, applies every later write, and
  // hands the fingerprints to the head with the operation. The queue's read
  // select therefore ends at a register, and the decision reads registers
  // only. An operation that returns from a place aside brings its
  // fingerprints with it.
  //
  // The history entries that the operation must apply are marked per
  // candidate as it enters the register, and the marks shift with the
  // history. The take then only picks the youngest marked write, which keeps
  // the stamp and slot compares off its path.
  logic                                     next_valid;
  queued_t                                  next;
  logic                                     next_insert;
  logic                                     next_fp_valid;
  logic                                     next_ready;
  logic                                     head_free;
  queued_t                                  fp_op;
  logic                                     fp_take;
  logic    [CANDIDATES-1:0][      FP_W-1:0] next_fp;
  logic    [CANDIDATES-1:0][      FP_W-1:0] next_fp_now;
  logic    [CANDIDATES-1:0][      FP_W-1:0] head_fp;
  logic    [CANDIDATES-1:0][      FP_W-1:0] head_fp_now;
  logic    [CANDIDATES-1:0][    SLOT_W-1:0] fp_slot;
  logic    [CANDIDATES-1:0][      FP_W-1:0] fp_now;
  logic    [CANDIDATES-1:0][      FP_W-1:0] fp_next;
  logic    [   STAMP_W-1:0]                 load_span;
  logic    [CANDIDATES-1:0][    SLOT_W-1:0] load_slot;
  logic    [   HISTORY-1:0][CANDIDATES-1:0] load_hits;
  logic    [CANDIDATES-1:0]                 load_write_hit;
  logic    [CANDIDATES-1:0]                 next_write_hit;
  logic    [   HISTORY-1:0][CANDIDATES-1:0] next_hits;

  assign next_insert = next_valid && (next.op.op == WB_INSERT);
  assign fp_op = next;
  assign fp_take = result_valid && next_insert && !next_fp_valid;
  assign result_pop = fp_take;
  assign next_ready = next_valid && (!next_insert || next_fp_valid || fp_take);

  // Operations aside are older than those in the queue
  assign head_free = !head_valid || head_pop || head_aside;
  assign head_from_aside = aside_found && head_free;
  assign head_from_next = !aside_found && next_ready && head_free && queue_room;
  assign head_load = head_from_aside || head_from_next;
  assign next_load = queue_out_valid && (!next_valid || head_from_next);

  always_comb begin
    fp_slot[0] = slot_of(fp_op.op.bucket1[BBU-1:0], 1'b0);
    fp_slot[1] = slot_of(fp_op.op.bucket1[BBU-1:0], 1'b1);
    fp_slot[2] = slot_of(fp_op.op.bucket2[BBU-1:0], 1'b0);
    fp_slot[3] = slot_of(fp_op.op.bucket2[BBU-1:0], 1'b1);
  end

  // Marks of an operation entering the register: the newest load_span
  // entries are the writes at or after its read
  always_comb begin
    load_slot[0] = slot_of(queue_out.op.bucket1[BBU-1:0], 1'b0);
    load_slot[1] = slot_of(queue_out.op.bucket1[BBU-1:0], 1'b1);
    load_slot[2] = slot_of(queue_out.op.bucket2[BBU-1:0], 1'b0);
    load_slot[3] = slot_of(queue_out.op.bucket2[BBU-1:0], 1'b1);
  end

  assign load_span = write_count - queue_out.stamp;

  always_comb begin
    for (int entry = 0; entry < HISTORY; entry++) begin
      for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
        load_hits[entry][candidate] = history_valid[entry] && (STAMP_W'(entry) < load_span) &&
            (history_slot[entry] == load_slot[candidate]);
      end
    end
    for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
      load_write_hit[candidate] = SLOT_W'(history_slot_in) == load_slot[candidate];
      next_write_hit[candidate] = SLOT_W'(history_slot_in) == fp_slot[candidate];
    end
  end

  // Marks shift with the history
  always_ff @(posedge clk) begin
    if (next_load && history_write) begin
      next_hits <= {load_hits[HISTORY-2:0], load_write_hit};
    end else if (next_load) begin
      next_hits <= load_hits;
    end else if (history_write) begin
      next_hits <= {next_hits[HISTORY-2:0], next_write_hit};
    end
  end

  // The read, then the youngest marked write, picked by a tree of pairs
  // (node n over nodes 2n and 2n + 1, the younger on the left)
  localparam int PICK_SPAN = 1 << $clog2(HISTORY);

  logic [CANDIDATES-1:0][FP_W-1:0] read_fp;

  assign read_fp = {result[7:4], result[3:0], result[15:12], result[11:8]};

  for (genvar candidate = 0; candidate < CANDIDATES; candidate++) begin : g_pick
    logic [2*PICK_SPAN-1:1]           node_hit;
    logic [2*PICK_SPAN-1:1][FP_W-1:0] node_fp;

    always_comb begin
      for (int leaf = 0; leaf < HISTORY; leaf++) begin
        node_hit[PICK_SPAN+leaf] = next_hits[leaf][candidate];
        node_fp[PICK_SPAN+leaf]  = history_fp[leaf];
      end
      for (int leaf = HISTORY; leaf < PICK_SPAN; leaf++) begin
        node_hit[PICK_SPAN+leaf] = 1'b0;
        node_fp[PICK_SPAN+leaf]  = '0;
      end
      for (int node = PICK_SPAN - 1; node > 0; node--) begin
        node_hit[node] = node_hit[2*node] || node_hit[2*node+1];
        node_fp[node]  = node_hit[2*node] ? node_fp[2*node] : node_fp[2*node+1];
      end
    end

    assign fp_now[candidate] = node_hit[1] ? node_fp[1] : read_fp[candidate];
  end

  // The write of this cycle joins the history only at the next edge
  always_comb begin
    next_fp_now = fp_take ? fp_now : next_fp;
    head_fp_now = head_fp;
    for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
      if (history_write && next_write_hit[candidate]) begin
        next_fp_now[candidate] = history_fp_in;
      end
      if (history_write && (SLOT_W'(history_slot_in) == candidate_slot[candidate])) begin
        head_fp_now[candidate] = history_fp_in;
      end
    end
  end

  always_comb begin
    fp_next = head_fp_now;
    if (head_from_aside) begin
      fp_next = aside_fp_now[aside_pick];
    end else if (head_from_next) begin
      fp_next = next_fp_now;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_valid    <= 1'b0;
      next_fp_valid <= 1'b0;
      head_valid    <= 1'b0;
    end else begin
      if (next_load) begin
        next_valid <= 1'b1;
      end else if (head_from_next) begin
        next_valid <= 1'b0;
      end
      if (next_load) begin
        next_fp_valid <= 1'b0;
      end else if (fp_take) begin
        next_fp_valid <= 1'b1;
      end
      if (head_load) begin
        head_valid <= 1'b1;
      end else if (head_pop || head_aside) begin
        head_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (next_load) begin
      next <= queue_out;
    end
    next_fp <= next_fp_now;
    if (head_from_aside) begin
      head          <= aside_entry[aside_pick];
      head_returned <= 1'b1;
      head_place    <= aside_pick;
    end else if (head_from_next) begin
      head          <= next;
      head_returned <= 1'b0;
    end
    head_fp <= fp_next;
  end

  assign candidate_fp = head_fp;

  always_comb begin
    for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
      own_mask[candidate] = candidate_fp[candidate] == head.op.fp;
      free_mask[candidate] = (candidate_fp[candidate] == '0) &&
          !(work_reserves && (work_target == candidate_slot[candidate]));
      for (int entry = 0; entry < OWN_ENTRIES; entry++) begin
        if (own_held_valid[entry] && (own_held_slot[entry] == candidate_slot[candidate])) begin
          free_mask[candidate] = 1'b0;
        end
      end
    end
    if (head_bucket1 == head_bucket2) begin
      own_mask[3:2]  = 2'b00;
      free_mask[3:2] = 2'b00;
    end
  end

  // Buckets held by a mover: an insert's candidates or a delete's slot
  always_comb begin
    for (int lock = 0; lock < LOCKS; lock++) begin
      head_locks[lock] = lock_valid[lock] &&
          (((head.op.op == WB_INSERT) &&
            ((lock_bucket[lock] == head_bucket1) || (lock_bucket[lock] == head_bucket2))) ||
           ((head.op.op == WB_DELETE) && head.op.slot_valid &&
            (lock_bucket[lock] == bucket_of(head.op.slot))));
    end
  end

  assign head_locked = head_locks != '0;

  // ---------------------------------------------------------------------------
  // Places aside
  // ---------------------------------------------------------------------------

  // An operation whose bucket a mover holds leaves the head for a place
  // aside, so the operations behind it go on. It returns to the head once the
  // locks it met are gone and no older operation aside shares a bucket with
  // it, and goes back to its place if a new lock holds it then. An operation
  // that shares a bucket with one aside goes aside behind it, so the
  // write-backs of one bucket, and therefore of one flow, keep their order. An
  // insert takes its fingerprints aside, and every write keeps them current.
  always_comb begin
    for (int place = 0; place < PLACES; place++) begin
      aside_in_head[place] = head_valid && head_returned && (head_place == PLACE_W'(place));
      head_share[place] = aside_valid[place] && shares_bucket(
        head_bucket1,
        head_bucket2,
        aside_entry[place].op.bucket1[BBU-1:0],
        aside_entry[place].op.bucket2[BBU-1:0]
      );
    end
  end

  // An operation that returned is older than every operation aside that
  // shares a bucket with it
  assign behind_aside = !head_returned && (head_share != '0);
  assign head_aside   = head_valid && (head_locked || behind_aside);

  // Readiness is registered to keep the lock compare off the pick
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aside_ready <= '0;
    end else begin
      for (int place = 0; place < PLACES; place++) begin
        aside_ready[place] <= aside_valid[place] && !aside_in_head[place] &&
            ((aside_locks[place] & lock_valid) == '0) &&
            ((aside_after[place] & aside_valid) == '0);
      end
    end
  end

  assign aside_eligible = aside_ready & ~aside_in_head;

  hd_prio_enc #(
      .N(PLACES)
  ) u_aside_pick (
      .request(aside_eligible),
      .index  (aside_pick),
      .found  (aside_found)
  );

  hd_prio_enc #(
      .N(PLACES)
  ) u_aside_free (
      .request(~aside_valid),
      .index  (aside_free),
      /* verilator lint_off PINCONNECTEMPTY */
      .found  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // The queue hands over an operation only while a place would be left for
  // it after the head's own operation went aside, so the head never waits
  // for a place while an operation aside waits for the head
  always_comb begin
    int free_places;
    free_places = 0;
    for (int place = 0; place < PLACES; place++) begin
      free_places += int'(!aside_valid[place]);
    end
    queue_room = (free_places >= 2) || ((free_places == 1) && !(head_valid && !head_returned));
  end

  assign aside_place = head_returned ? head_place : aside_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aside_valid <= '0;
    end else begin
      for (int place = 0; place < PLACES; place++) begin
        if (head_aside && (aside_place == PLACE_W'(place))) begin
          aside_valid[place] <= 1'b1;
        end else if (aside_in_head[place] && head_pop) begin
          aside_valid[place] <= 1'b0;
        end
      end
    end
  end

  // Fingerprints aside follow every write, also while their operation is back
  // at the head
  always_comb begin
    for (int place = 0; place < PLACES; place++) begin
      for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
        aside_fp_now[place][candidate] = aside_fp[place][candidate];
        if (history_write && (SLOT_W'(history_slot_in) == slot_of(
                candidate[1] ? aside_entry[place].op.bucket2[BBU-1:0] :
                               aside_entry[place].op.bucket1[BBU-1:0],
                candidate[0]
            ))) begin
          aside_fp_now[place][candidate] = history_fp_in;
        end
      end
    end
  end

  // A place taken anew leaves the order of the others
  always_ff @(posedge clk) begin
    for (int place = 0; place < PLACES; place++) begin
      if (head_aside && (aside_place == PLACE_W'(place))) begin
        aside_locks[place] <= head_locks;
      end else begin
        aside_locks[place] <= aside_locks[place] & lock_valid;
      end
      if (head_aside && !head_returned && (aside_free == PLACE_W'(place))) begin
        aside_entry[place] <= head;
        aside_fp[place]    <= head_fp_now;
        aside_after[place] <= head_share;
      end else begin
        aside_fp[place] <= aside_fp_now[place];
        if (head_aside && !head_returned) begin
          aside_after[place][aside_free] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decision and hand-over
  // ---------------------------------------------------------------------------

  // An insert with its own fingerprint among the candidates and a free slot
  // reads those key lines in hd_ftab_own, holding the free slot meanwhile
  assign head_fast = (own_mask == '0) && (free_mask != '0);
  assign head_own = (own_mask != '0) && (free_mask != '0);
  assign head_target = candidate_slot[index_of(lowest(free_mask))];
  assign head_ready = head_valid && !head_locked && !behind_aside && finish_room;

  // A failed own-key insert starts a mover only over buckets that no mover
  // holds, as the head does
  always_comb begin
    own_retry_locked = 1'b0;
    for (int lock = 0; lock < LOCKS; lock++) begin
      if (lock_valid[lock] && ((lock_bucket[lock] == own_retry_op.bucket1[BBU-1:0]) ||
                               (lock_bucket[lock] == own_retry_op.bucket2[BBU-1:0]))) begin
        own_retry_locked = 1'b1;
      end
    end
  end

  // The work stage takes an operation in the cycle its predecessor finishes,
  // a decided own-key insert ahead of the head. An own-key insert whose key
  // lines could not be read starts a mover ahead of the head instead, which
  // reads them again and ends the insert as full if they fail once more.
  always_comb begin
    work_load        = 1'b0;
    own_load         = 1'b0;
    head_mover_start = 1'b0;
    own_take         = own_done_valid && work_free;
    own_retry        = own_retry_valid && !own_retry_locked && mover_free;
    if (head_ready) begin
      if (!head_insert || head_fast) begin
        work_load = work_free && !own_done_valid;
      end else if (head_own) begin
        own_load = own_load_ready;
      end else begin
        head_mover_start = mover_free && !own_retry;
      end
    end
  end

  assign mover_start = head_mover_start || own_retry;
  assign head_pop = work_load || own_load || head_mover_start;

  // Registered to keep the head's decision off the write-back port's ready.
  // The wait it picks is a cycle late only when the head changes without a
  // pop, and a pop clears the full count anyway. The queue also waits behind
  // a lock while the places aside are taken.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      relocation_ahead <= 1'b0;
    end else begin
      relocation_ahead <= (head_insert && !head_locked && !behind_aside && !head_fast &&
                           !head_own) || (next_valid && !aside_found && !queue_room);
    end
  end

  // ---------------------------------------------------------------------------
  // Work stage: table writes, half-open operation and answer
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    WORK_STATE,
    WORK_KEY,
    WORK_DONE
  } work_step_e;

  work_step_e work_step;
  logic       work_half_done;
  logic       work_half_fire;
  logic       work_has_write;
  logic       work_note;
  logic       work_mem_valid;
  logic       work_mem_fire;
  logic       work_half_valid;
  logic       work_half_ready;
  logic       work_finish;
  logic       work_inserted;
  logic       work_removed;

  assign work_has_write = (work.op == WB_INSERT) || ((work.op == WB_DELETE) && work.slot_valid);
  assign work_reserves = work_valid && (work.op == WB_INSERT);

  // The key line or the delete changes the fingerprint and makes a notice.
  // An insert is answered once its key line and its half-open removal are
  // both taken.
  assign work_note = ((work.op == WB_INSERT) && (work_step == WORK_KEY)) || (work.op == WB_DELETE);
  assign work_mem_valid = work_valid && work_has_write && (!work_note || note_room) &&
      !((work.op == WB_INSERT) && (work_step == WORK_DONE));
  assign work_mem_fire = work_mem_valid && mem_req_ready && (port_owner == PORT_WORK);
  assign work_half_valid = work_valid && !work_half_done &&
      ((work.op == WB_INSERT) || (work.op == WB_HALF_OPEN) || (work.op == WB_HALF_OPEN_DEL));
  assign work_half_fire = work_half_valid && work_half_ready;

  always_comb begin
    work_finish = 1'b0;
    if (work_valid) begin
      case (work.op)
        WB_INSERT: begin
          work_finish = ((work_step == WORK_DONE) || ((work_step == WORK_KEY) && work_mem_fire)) &&
              (work_half_done || work_half_fire);
        end
        WB_DELETE: begin
          work_finish = !work.slot_valid || work_mem_fire;
        end
        WB_HALF_OPEN, WB_HALF_OPEN_DEL: begin
          work_finish = work_half_fire;
        end
        default: begin
          work_finish = 1'b1;
        end
      endcase
    end
  end

  assign work_free = !work_valid || work_finish;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      work_valid <= 1'b0;
      work_step  <= WORK_STATE;
    end else begin
      if (work_load || own_take) begin
        work_valid <= 1'b1;
        work_step  <= WORK_STATE;
      end else if (work_finish) begin
        work_valid <= 1'b0;
      end else if ((work.op == WB_INSERT) && work_mem_fire) begin
        work_step <= (work_step == WORK_STATE) ? WORK_KEY : WORK_DONE;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (own_take) begin
      work           <= own_done_op;
      work_target    <= own_done_slot;
      work_half_done <= 1'b0;
    end else if (work_load) begin
      work           <= head.op;
      work_target    <= head_target;
      work_half_done <= 1'b0;
    end else if (work_half_fire) begin
      work_half_done <= 1'b1;
    end
  end

  assign work_inserted = work_finish && (work.op == WB_INSERT);
  assign work_removed  = work_finish && (work.op == WB_DELETE) && work.slot_valid;

  // Fingerprint write of the work stage
  always_comb begin
    fast_fp_write = work_mem_fire && work_note;
    fast_fp_slot  = work_target[BBU:0];
    fast_fp       = work.fp;
    if (work.op == WB_DELETE) begin
      fast_fp_slot = work.slot[BBU:0];
      fast_fp      = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Movers
  // ---------------------------------------------------------------------------

  localparam int BUSY = 1 + 2 * OWN_ENTRIES;

  logic                                       mover_idle;
  logic                                       mover_table_full;

  logic                                       mover_done;
  logic                                       mover_done_take;
  // Of a mover's operation only the fields of the answer are used
  /* verilator lint_off UNUSEDSIGNAL */
  hd_ftab_wb_t                                mover_done_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       mover_slot_valid;
  logic                                       mover_full;
  logic          [       SLOT_W-1:0]          mover_slot;
  logic          [         BUSY-1:0]          busy_valid;
  logic          [         BUSY-1:0][BBU-1:0] busy_bucket;
  logic                                       mover_fp_read_valid;
  logic          [          BBU-1:0]          mover_fp_a;
  logic          [          BBU-1:0]          mover_fp_b;
  logic          [      MOVER_W-1:0]          mover_fp_index;
  logic                                       mover_fp_write;
  logic          [            BBU:0]          mover_fp_slot;
  logic          [         FP_W-1:0]          mover_fp;
  logic                                       mover_mem_valid;
  logic                                       mover_mem_ready;
  hd_mem_req_t                                mover_mem_req;
  logic                                       mover_half_valid;
  logic                                       mover_half_ready;
  logic          [HALF_SET_BITS-1:0]          mover_half_set;
  hd_key_t                                    mover_half_key;
  logic                                       mover_note_valid;
  hd_slot_note_t                              mover_note;
  logic                                       mover_mem_note;

  // Buckets that the work stage and the own-key places still work on
  always_comb begin
    busy_valid[0] = work_valid &&
        ((work.op == WB_INSERT) || ((work.op == WB_DELETE) && work.slot_valid));
    busy_bucket[0] = (work.op == WB_DELETE) ? bucket_of(work.slot) : bucket_of(work_target);
    for (int entry = 0; entry < OWN_ENTRIES; entry++) begin
      busy_valid[1+2*entry]  = own_held_valid[entry];
      busy_bucket[1+2*entry] = bucket_of(own_held_candidates[entry][0]);
      busy_valid[2+2*entry]  = own_held_valid[entry];
      busy_bucket[2+2*entry] = bucket_of(own_held_candidates[entry][2]);
    end
  end

  hd_ftab_movers #(
      .HALF_SET_BITS(HALF_SET_BITS),
      .BUSY         (BUSY)
  ) u_movers (
      .clk             (clk),
      .rst_n           (rst_n),
      .table_line_base (table_line_base),
      .idle            (mover_idle),
      .start           (mover_start),
      .start_ready     (mover_free),
      .start_op        (own_retry ? own_retry_op : head.op),
      .done_valid      (mover_done),
      .done_take       (mover_done_take),
      .done_op         (mover_done_op),
      .done_slot_valid (mover_slot_valid),
      .done_full       (mover_full),
      .done_slot       (mover_slot),
      .lock_valid      (lock_valid),
      .lock_bucket     (lock_bucket),
      .busy_valid      (busy_valid),
      .busy_bucket     (busy_bucket),
      .fp_read_valid   (mover_fp_read_valid),
      .fp_read_ready   (fp_read_ready),
      .fp_read_bucket_a(mover_fp_a),
      .fp_read_bucket_b(mover_fp_b),
      .fp_read_mover   (mover_fp_index),
      .fp_result_valid (fp_result_valid && fp_result_id[0]),
      .fp_result_mover (fp_result_id[OP_FP_ID_W-1:1]),
      .fp_result_a     (fp_result_a),
      .fp_result_b     (fp_result_b),
      .fp_write_valid  (mover_fp_write),
      .fp_write_slot   (mover_fp_slot),
      .fp_write_fp     (mover_fp),
      .mem_req_valid   (mover_mem_valid),
      .mem_req_ready   (mover_mem_ready),
      .mem_req         (mover_mem_req),
      .mem_req_note    (mover_mem_note),
      .note_room       (note_room),
      .mem_rsp_valid   (mem_rsp_valid && (mem_rsp.tag[TAG_W-1-:2] == TAG_GROUP_MOVER)),
      .mem_rsp         (mem_rsp),
      .half_valid      (mover_half_valid),
      .half_ready      (mover_half_ready),
      .half_set        (mover_half_set),
      .half_key        (mover_half_key),
      .query_bucket    (query_bucket),
      .query_busy      (query_busy),
      .resid_slot      (resid_slot),
      .resid_busy      (resid_busy),
      .note_valid      (mover_note_valid),
      .note            (mover_note),
      .event_valid     (event_valid),
      .event_ready     (event_ready),
      .event_rec       (event_rec),
      .stat_table_full (mover_table_full)
  );

  // ---------------------------------------------------------------------------
  // Own-key inserts
  // ---------------------------------------------------------------------------

  logic        own_read_valid;
  logic        own_read_ready;
  hd_mem_req_t own_read_req;

  hd_ftab_own #(
      .ENTRIES(OWN_ENTRIES)
  ) u_own (
      .clk(clk),
      .rst_n(rst_n),
      .table_line_base(table_line_base),
      .empty(own_empty),
      .load_ready(own_load_ready),
      .load(own_load),
      .load_op(head.op),
      .load_own(own_mask),
      .load_slots(candidate_slot),
      .load_free(head_target),
      .held_valid(own_held_valid),
      .held_slot(own_held_slot),
      .held_candidates(own_held_candidates),
      .read_valid(own_read_valid),
      .read_ready(own_read_ready),
      .read_req(own_read_req),
      .rsp_valid(mem_rsp_valid && !mem_rsp.write && (mem_rsp.tag[TAG_W-1-:2] == TAG_GROUP_WBACK)),
      .rsp(mem_rsp),
      .done_valid(own_done_valid),
      .done_take(own_take),
      .done_op(own_done_op),
      .done_slot(own_done_slot),
      .retry_valid(own_retry_valid),
      .retry_take(own_retry),
      .retry_op(own_retry_op)
  );

  // ---------------------------------------------------------------------------
  // Table port
  // ---------------------------------------------------------------------------

  // The work stage's writes go first, then own-key reads, then the movers. A
  // request on the port keeps it until taken.
  logic        port_held;
  port_owner_e port_owner_held;
  port_owner_e port_pick;

  always_comb begin
    port_pick = PORT_WORK;
    if (!work_mem_valid && own_read_valid) begin
      port_pick = PORT_OWN;
    end else if (!work_mem_valid && mover_mem_valid) begin
      port_pick = PORT_MOVER;
    end
  end

  assign port_owner = port_held ? port_owner_held : port_pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_held <= 1'b0;
    end else begin
      port_held <= mem_req_valid && !mem_req_ready;
    end
    port_owner_held <= port_owner;
  end

  assign own_read_ready  = mem_req_ready && (port_owner == PORT_OWN);
  assign mover_mem_ready = mem_req_ready && (port_owner == PORT_MOVER);

  // Table writes of the work stage
  hd_mem_req_t work_mem_req;

  always_comb begin
    work_mem_req            = '0;
    work_mem_req.write      = 1'b1;
    work_mem_req.group_last = 1'b1;
    work_mem_req.tag        = {TAG_GROUP_WBACK, 4'h0};
    work_mem_req.strobe     = '1;
    if (work.op == WB_DELETE) begin
      work_mem_req.line   = table_line_base + HBM_LINE_ADDR_W'({work.slot, 1'b0});
      work_mem_req.strobe = LINE_BYTES'(1) << (LINE_BYTES - 1);
    end else if (work_step == WORK_STATE) begin
      work_mem_req.line = table_line_base + HBM_LINE_ADDR_W'({work_target, 1'b1});
      work_mem_req.data = work.record.state_line;
    end else begin
      work_mem_req.line   = table_line_base + HBM_LINE_ADDR_W'({work_target, 1'b0});
      work_mem_req.data   = key_line_of(work);
      work_mem_req.strobe = KEY_LINE_STROBE;
    end
  end

  // The key line takes the request's hashes and record only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hd_key_line_t key_line_of(hd_ftab_wb_t request);
    hd_key_line_t   line;
    hd_key_hashes_t hashes;
    hashes                     = '0;
    hashes.fp                  = request.fp;
    hashes.bucket1             = request.bucket1;
    hashes.bucket2             = request.bucket2;
    line                       = request.record.key_line;
    line.flags[KEY_LINE_VALID] = 1'b1;
    line.hashes                = hashes;
    return line;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Timer field of a new key line. The stamp is the wheel's current one, held
  // while the port waits, so the line and its notice carry the same stamp and
  // the request stays stable until it is taken.
  localparam int TIMER_FIELD_W = 16;

  logic                     stamp_key_line;
  logic [TIMER_STAMP_W-1:0] stamp_held;
  logic [TIMER_STAMP_W-1:0] stamp_now;
  logic [TIMER_FIELD_W-1:0] timer_field;

  assign stamp_key_line = ((port_owner == PORT_WORK) && (work.op == WB_INSERT) &&
                           (work_step == WORK_KEY)) ||
      ((port_owner == PORT_MOVER) && mover_mem_note);
  assign stamp_now = port_held ? stamp_held : note_stamp;
  assign timer_field = {1'b1, 3'b000, TICK_W'(stamp_now)};

  always_ff @(posedge clk) begin
    stamp_held <= stamp_now;
  end

  always_comb begin
    case (port_owner)
      PORT_OWN: begin
        mem_req_valid = own_read_valid;
        mem_req       = own_read_req;
      end
      PORT_MOVER: begin
        mem_req_valid = mover_mem_valid;
        mem_req       = mover_mem_req;
      end
      default: begin
        mem_req_valid = work_mem_valid;
        mem_req       = work_mem_req;
      end
    endcase
    if (stamp_key_line) begin
      mem_req.data[TIMER_FIELD_W-1:0] = timer_field;
      mem_req.strobe[1:0]             = 2'b11;
    end
  end

  // ---------------------------------------------------------------------------
  // Fingerprint port
  // ---------------------------------------------------------------------------

  // Reads: a mover first, then the front. The read ID names the mover.
  assign fp_read_ready_fast = fp_read_ready && !mover_fp_read_valid;

  always_comb begin
    fp_read_valid    = front_fp_read;
    fp_read_bucket_a = front.bucket1[BBU-1:0];
    fp_read_bucket_b = front.bucket2[BBU-1:0];
    fp_read_id       = '0;
    if (mover_fp_read_valid) begin
      fp_read_valid    = 1'b1;
      fp_read_bucket_a = mover_fp_a;
      fp_read_bucket_b = mover_fp_b;
      fp_read_id       = {mover_fp_index, 1'b1};
    end
  end

  // Writes go with key lines and deletes, so one port owner writes at a time
  assign history_write   = fast_fp_write || mover_fp_write;
  assign history_slot_in = mover_fp_write ? mover_fp_slot : fast_fp_slot;
  assign history_fp_in   = mover_fp_write ? mover_fp : fast_fp;

  assign fp_write_valid  = history_write;
  assign fp_write_slot   = history_slot_in;
  assign fp_write_fp     = history_fp_in;

  // ---------------------------------------------------------------------------
  // Half-open port
  // ---------------------------------------------------------------------------

  logic half_held;
  logic half_mover;
  logic half_mover_held;

  assign half_mover       = half_held ? half_mover_held : (!work_half_valid && mover_half_valid);
  assign work_half_ready  = half_ready && !half_mover;
  assign mover_half_ready = half_ready && half_mover;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_held <= 1'b0;
    end else begin
      half_held <= half_valid && !half_ready;
    end
    half_mover_held <= half_mover;
  end

  always_comb begin
    half_valid = work_half_valid && !half_mover;
    half_kind  = (work.op == WB_HALF_OPEN) ? HALF_WRITE : HALF_DELETE;
    half_set   = work.record.key_line.flow_id[HALF_SET_BITS-1:0];
    half_entry = half_entry_of(work.record);
    if (work.op != WB_HALF_OPEN) begin
      half_entry              = '0;
      half_entry.key_line.key = work.record.key_line.key;
    end
    if (half_mover) begin
      half_valid              = mover_half_valid;
      half_kind               = HALF_DELETE;
      half_set                = mover_half_set;
      half_entry              = '0;
      half_entry.key_line.key = mover_half_key;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot notices
  // ---------------------------------------------------------------------------

  logic          note_push;
  hd_slot_note_t note_in;

  // Room is checked before every write that makes a notice
  /* verilator lint_off UNUSEDSIGNAL */
  logic          note_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    note_push        = fast_fp_write;
    note_in          = '0;
    note_in.kind     = (work.op == WB_DELETE) ? NOTE_REMOVE : NOTE_INSERT;
    note_in.flow_id  = work.record.key_line.flow_id;
    note_in.slot     = (work.op == WB_DELETE) ? work.slot : work_target;
    note_in.old_slot = '0;
    note_in.state    = work.record.state_line.state;
    if (mover_note_valid) begin
      note_push = 1'b1;
      note_in   = mover_note;
    end
    note_in.stamp = stamp_now;
  end

  hd_fifo_ram #(
      .WIDTH($bits(hd_slot_note_t)),
      .DEPTH(NOTE_DEPTH)
  ) u_notes (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (note_push),
      .in_ready (note_in_ready),
      .in_data  (note_in),
      .out_valid(note_valid),
      .out_ready(note_ready),
      .out_data (note),
      .count    (note_count)
  );

  // A notice may still be in the push register, so one place is kept spare
  assign note_room = note_count < NOTE_COUNT_W'(NOTE_DEPTH - 1);

  // ---------------------------------------------------------------------------
  // Answers
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [ENGINE_W-1:0] engine;
    logic [CELL_W-1:0]   cell_index;
    logic [WB_ID_W-1:0]  id;
    logic                slot_valid;
    logic [SLOT_W-1:0]   slot;
    logic                table_full;
    logic                refused;
  } answer_t;

  // A refused insert is answered from the front, every other write-back when
  // its stage or mover finishes, so answers leave in any order and the binder
  // matches them by ID. An operation leaves the head only with a place kept
  // for its answer.
  answer_t              refusal_in;
  answer_t              refusal;
  logic                 refusal_valid;
  answer_t              finish_in;
  answer_t              finish;
  logic                 finish_valid;
  logic                 finish_any;
  logic    [ANSWER_W:0] finish_open;


  always_comb begin
    refusal_in            = '0;
    refusal_in.engine     = front.engine;
    refusal_in.cell_index = front.cell_index;
    refusal_in.id         = front.id;
    refusal_in.table_full = 1'b1;
    refusal_in.refused    = 1'b1;
  end

  // The work stage answers first, and a mover holds its answer until taken
  assign mover_done_take = mover_done && !work_finish;

  assign finish_any = work_finish || mover_done;

  always_comb begin
    finish_in.engine     = work.engine;
    finish_in.cell_index = work.cell_index;
    finish_in.id         = work.id;
    finish_in.slot_valid = work.op == WB_INSERT;
    finish_in.slot       = (work.op == WB_INSERT) ? work_target : '0;
    finish_in.table_full = 1'b0;
    finish_in.refused    = 1'b0;
    if (!work_finish) begin
      finish_in.engine     = mover_done_op.engine;
      finish_in.cell_index = mover_done_op.cell_index;
      finish_in.id         = mover_done_op.id;
      finish_in.slot_valid = mover_slot_valid;
      finish_in.slot       = mover_slot;
      finish_in.table_full = mover_full;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH($bits(answer_t)),
      .DEPTH(REFUSALS)
  ) u_refusals (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (front_refuse),
      .in_ready (refusal_ready),
      .in_data  (refusal_in),
      .out_valid(refusal_valid),
      .out_ready(refusal_valid && !finish_valid),
      .out_data (refusal),
      .count    ()
  );

  hd_fifo #(
      .WIDTH($bits(answer_t)),
      .DEPTH(ANSWERS)
  ) u_finished (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (finish_any),
      .in_ready (),
      .in_data  (finish_in),
      .out_valid(finish_valid),
      .out_ready(finish_valid),
      .out_data (finish),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign finish_room = finish_open < (ANSWER_W + 1)'(ANSWERS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish_open     <= '0;
      rsp_valid       <= 1'b0;
      cell_update     <= 1'b0;
      stat_insert     <= 1'b0;
      stat_remove     <= 1'b0;
      stat_table_full <= 1'b0;
      stat_refused    <= 1'b0;
    end else begin
      finish_open     <= finish_open + (ANSWER_W + 1)'(head_pop) - (ANSWER_W + 1)'(finish_valid);
      rsp_valid       <= finish_valid || refusal_valid;
      cell_update     <= finish_valid || refusal_valid;
      stat_insert     <= work_inserted || (mover_done_take && mover_slot_valid);
      stat_remove     <= work_removed;
      stat_table_full <= mover_table_full;
      stat_refused    <= front_refuse;
    end
  end

  always_ff @(posedge clk) begin
    if (finish_valid) begin
      {rsp.engine, rsp.cell_index, rsp.id, rsp.slot_valid, rsp.slot, rsp.table_full,
       rsp.refused} <= finish;
    end else begin
      {rsp.engine, rsp.cell_index, rsp.id, rsp.slot_valid, rsp.slot, rsp.table_full,
       rsp.refused} <= refusal;
    end
  end

  assign idle = !front_valid && !queue_out_valid && !next_valid && !head_valid &&
      (aside_valid == '0) && !work_valid && mover_idle && own_empty && !refusal_valid &&
      (finish_open == '0);

endmodule
