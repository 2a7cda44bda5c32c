// =============================================================================
// hd_ftab_chk.sv: flow table handshake and invariant checks
// =============================================================================

module hd_ftab_chk #(
    parameter int HISTORY = 144
) (
    input logic clk,
    input logic rst_n,
    input logic ctx_req_valid,
    input logic ctx_req_ready,
    input logic mem_ctx_valid,
    input logic mem_ctx_ready,
    input hd_pkg::hd_mem_req_t mem_ctx_req,
    input logic mem_table_valid,
    input logic mem_table_ready,
    input hd_pkg::hd_mem_req_t mem_table_req,
    input logic control_valid,
    input logic control_ready,
    input hd_pkg::hd_lookup_t control_req,
    input logic task_offered,
    input logic task_granted,
    input logic event_valid,
    input logic event_ready,
    input hd_pkg::hd_event_t event_rec,
    input logic wb_valid,
    input logic wb_ready,
    input logic wb_rsp_valid,
    input logic clear_busy,
    input logic [hd_pkg::CTX_TAGS-1:0] tag_free,
    input logic tag_return,
    input logic [hd_pkg::TAG_W-1:0] tag_return_tag,
    input logic [hd_ftab_pkg::LOOKUPS-1:0] lookup_free,
    input logic free_valid,
    input logic [hd_ftab_pkg::LOOKUP_W-1:0] free_lookup,
    input logic [hd_ftab_pkg::LOOKUPS-1:0] free_mask,
    input logic op_idle,
    input logic dlv_valid,
    input logic fp_take,
    input logic [8:0] history_span,
    input logic marks_valid,
    input logic [HISTORY-1:0][hd_ftab_pkg::CANDIDATES-1:0] marks,
    input logic [HISTORY-1:0] history_valid,
    input logic [HISTORY-1:0][hd_pkg::SLOT_W-1:0] history_slot,
    input logic [hd_ftab_pkg::CANDIDATES-1:0][hd_pkg::SLOT_W-1:0] mark_slot,
    input logic half_valid,
    input logic half_sweep,
    input logic [hd_ftab_pkg::MOVERS*hd_ftab_pkg::MOVER_LOCKS-1:0] lock_valid,
    input logic [hd_ftab_pkg::MOVERS*hd_ftab_pkg::MOVER_LOCKS-1:0][hd_pkg::BUCKET_BITS-1:0] lock_bucket,
    input logic mover_start,
    input logic [hd_pkg::BUCKET_BITS-1:0] start_bucket1,
    input logic [hd_pkg::BUCKET_BITS-1:0] start_bucket2,
    input logic admit_from_slice,
    input logic admit_returned,
    input logic [hd_ftab_pkg::ASIDE_PLACES-1:0] aside_valid,
    input logic returned_valid,
    input logic returned_start,
    input logic returned_first
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Requests held and stable until taken
  mem_ctx_hold :
  assert property (mem_ctx_valid && !mem_ctx_ready |=> mem_ctx_valid && $stable(mem_ctx_req));
  mem_table_hold :
  assert property (mem_table_valid && !mem_table_ready |=> mem_table_valid && $stable(
      mem_table_req
  ));
  control_hold :
  assert property (control_valid && !control_ready |=> control_valid && $stable(control_req));
  event_hold :
  assert property (event_valid && !event_ready |=> event_valid && $stable(event_rec));

  // A task lookup counted as offered is the one on the shared control port
  task_offer_on_port :
  assert property (task_offered |-> task_granted);

  // No bucket is in the chains of two movers
  localparam int LOCKS = hd_ftab_pkg::MOVERS * hd_ftab_pkg::MOVER_LOCKS;

  logic lock_shared;

  // Each pair of movers is compared once, from the held locks of the lower
  // mover to the locks of the movers after it, because the simulator runs
  // this at every edge
  always_comb begin
    lock_shared = 1'b0;
    for (int first = 0; first < LOCKS; first++) begin
      if (lock_valid[first]) begin
        for (int second = (first / hd_ftab_pkg::MOVER_LOCKS + 1) * hd_ftab_pkg::MOVER_LOCKS;
             second < LOCKS; second++) begin
          if (lock_valid[second] && (lock_bucket[first] == lock_bucket[second])) begin
            lock_shared = 1'b1;
          end
        end
      end
    end
  end

  movers_own_buckets :
  assert property (!lock_shared);

  // A mover starts only over buckets that no mover holds
  logic start_locked;

  always_comb begin
    start_locked = 1'b0;
    for (int lock = 0; lock < LOCKS; lock++) begin
      if (lock_valid[lock] &&
          ((lock_bucket[lock] == start_bucket1) || (lock_bucket[lock] == start_bucket2))) begin
        start_locked = 1'b1;
      end
    end
  end

  movers_start_free :
  assert property (mover_start |-> !start_locked);

  // The context port reads records, or one line of a record after a failed read
  mem_ctx_reads :
  assert property (mem_ctx_valid |-> !mem_ctx_req.write && mem_ctx_req.lines_minus_one <= 2'd1);

  // A tag or lookup index comes back only while it is out
  tag_free_once :
  assert property (tag_return |-> !tag_free[tag_return_tag]);
  lookup_free_once :
  assert property (free_valid |-> !lookup_free[free_lookup]);
  free_mask_token :
  assert property (free_mask == (free_valid ? hd_ftab_pkg::LOOKUPS'(1) << free_lookup : '0));

  // At most one context read per tag on the port
  logic [7:0] reads_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_out <= '0;
    end else begin
      reads_out <= reads_out + 8'(mem_ctx_valid && mem_ctx_ready) - 8'(tag_return);
    end
  end

  reads_within_tags :
  assert property (reads_out <= 8'(hd_pkg::CTX_TAGS));

  // One write-back response per accepted request, one delivery per context request
  logic [4:0] wb_open;
  logic [7:0] ctx_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_open  <= '0;
      ctx_open <= '0;
    end else begin
      wb_open  <= wb_open + 5'(wb_valid && wb_ready) - 5'(wb_rsp_valid);
      ctx_open <= ctx_open + 8'(ctx_req_valid && ctx_req_ready) - 8'(dlv_valid);
    end
  end

  // Front register, four refusals, the queue, twelve operations past the head
  // and an answer in its register
  wb_open_bound :
  assert property (wb_open <= 5'd22);
  wb_rsp_for_request :
  assert property (wb_rsp_valid |-> wb_open != '0);
  dlv_for_request :
  assert property (dlv_valid |-> ctx_open != '0);
  wb_no_accept_in_clear :
  assert property (clear_busy |-> !(wb_valid && wb_ready));
  op_idle_for_rsp :
  assert property (wb_rsp_valid |=> op_idle || wb_open != '0);

  // The head takes an insert's fingerprints with every write since its read
  // in the history of 144
  history_covers :
  assert property (fp_take |-> history_span <= 9'(HISTORY));

  // The marks of the operation ahead of the head are the history writes since
  // its read that touch its candidates
  logic [HISTORY-1:0][hd_ftab_pkg::CANDIDATES-1:0] marks_expected;

  always_comb begin
    for (int entry = 0; entry < HISTORY; entry++) begin
      for (int candidate = 0; candidate < hd_ftab_pkg::CANDIDATES; candidate++) begin
        marks_expected[entry][candidate] = history_valid[entry] && (9'(entry) < history_span) &&
            (history_slot[entry] == mark_slot[candidate]);
      end
    end
  end

  history_marks :
  assert property (marks_valid |-> marks == marks_expected);

  // The half-open sweep only takes cycles without an operation
  half_sweep_idle :
  assert property (half_sweep |-> !half_valid);

  // A lookup from the slice in the admission register always has a place
  // aside, and one that returned keeps its place until it starts, older than
  // every lookup aside that shares a bucket with it
  aside_room :
  assert property (admit_from_slice |-> aside_valid != '1);
  aside_kept :
  assert property (admit_returned |-> returned_valid);
  aside_order :
  assert property (returned_start |-> returned_first);

  // No ready in reset
  reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !ctx_req_ready && !wb_ready);

endmodule

bind hd_ftab hd_ftab_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctx_req_valid  (ctx_req.valid),
    .ctx_req_ready  (ctx_req.ready),
    .mem_ctx_valid  (mem_ctx.req_valid),
    .mem_ctx_ready  (mem_ctx.req_ready),
    .mem_ctx_req    (mem_ctx.req),
    .mem_table_valid(mem_table.req_valid),
    .mem_table_ready(mem_table.req_ready),
    .mem_table_req  (mem_table.req),
    .control_valid  (control.valid),
    .control_ready  (control.ready),
    .control_req    (control.req),
    .task_offered   (u_task.offered),
    .task_granted   (task_control_granted),
    .event_valid    (event_out.valid),
    .event_ready    (event_out.ready),
    .event_rec      (event_out.event_rec),
    .wb_valid       (wb.req_valid),
    .wb_ready       (wb.req_ready),
    .wb_rsp_valid   (wb.rsp_valid),
    .clear_busy     (clear_busy),
    .tag_free       (u_look.tag_free),
    .tag_return     (tag_return),
    .tag_return_tag (tag_return_tag),
    .lookup_free    (u_look.lookup_free),
    .free_valid     (free_valid),
    .free_lookup    (free_lookup),
    .free_mask      (free_mask),
    .op_idle        (op_idle),
    .dlv_valid      (ctx_dlv.valid),
    .fp_take        (u_op.fp_take),
    .history_span   (u_op.write_count - u_op.fp_op.stamp),
    .marks_valid    (u_op.next_valid),
    .marks          (u_op.next_hits),
    .history_valid  (u_op.history_valid),
    .history_slot   (u_op.history_slot),
    .mark_slot      (u_op.fp_slot),
    .half_valid     (half_valid),
    .half_sweep     (u_half.sweep_issue),
    .lock_valid     (lock_valid),
    .lock_bucket    (lock_bucket),
    .mover_start    (u_op.mover_start && u_op.mover_free),
    .start_bucket1  (u_op.u_movers.start_op.bucket1),
    .start_bucket2  (u_op.u_movers.start_op.bucket2),
    .admit_from_slice(u_look.admit_valid && !u_look.admit_returned),
    .admit_returned (u_look.admit_valid && u_look.admit_returned),
    .aside_valid    (u_look.aside_valid),
    .returned_valid (u_look.aside_valid[u_look.admit_place]),
    .returned_start (u_look.accept && u_look.admit_returned),
    .returned_first ((u_look.aside_after[u_look.admit_place] & u_look.aside_valid) == '0)
);
