// =============================================================================
// hd_ftab.sv: flow table, half-open table and task by slot
// =============================================================================

module hd_ftab #(
    parameter int HALF_SET_BITS  = $clog2(hd_pkg::HALF_OPEN_SETS),
    parameter int FP_BUCKET_BITS = hd_pkg::BUCKET_BITS,
    parameter int SLOT_SOURCES   = 2
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // only the table base, size and half-open timeout of the configuration are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  hd_pkg::hd_cfg_t         cfg,
    /* verilator lint_on UNUSEDSIGNAL */
           hd_ctx_req_if.dst        ctx_req,
           hd_ctx_dlv_if.src        ctx_dlv,
           hd_ftab_wb_if.table_side wb,
           hd_slot_task_if.dst      slot_task          [SLOT_SOURCES],
           hd_lookup_if.src         control,
           hd_ctl_done_if.src       ctl_done,
           hd_mem_if.client         mem_ctx,
           hd_mem_if.client         mem_table,
           hd_event_if.src          event_out,
           hd_slot_note_if.src      slot_note,
    input  logic                    clear_start,
    output logic                    clear_busy,
    output logic                    stat_insert,
    output logic                    stat_remove,
    output logic                    stat_table_full,
    output logic                    stat_refused_insert,
    output logic                    stat_half_open_hit,
    output logic                    stat_untracked,
    input  logic [hd_pkg::TIME_W-1:0] time_ns,
    input  logic [hd_pkg::LOAD_W-1:0] load_number,
    output logic                    stat_park_refused
);
  import hd_pkg::*;
  import hd_ftab_pkg::*;

  localparam int BBU = BUCKET_BITS;
  localparam int LOCKS = MOVER_LOCKS * MOVERS;
  localparam int META_W = LOOKUP_W + FP_W + 2 * BBU + SLOT_W + 3;
  localparam int FP_ID_W = META_W + 1;
  localparam int FP_ROW_W = BBU - 4;
  localparam int CLEAR_W = ((FP_ROW_W > HALF_SET_BITS) ? FP_ROW_W : HALF_SET_BITS) + 1;

  logic [HBM_LINE_ADDR_W-1:0] table_line_base;
  logic                       hold;

  // Registered to keep the configuration input off the table port's
  // address adders. A write of TABLE_BASE takes effect one cycle later.
  always_ff @(posedge clk) begin
    table_line_base <= cfg.table_base[HBM_ADDR_W-1:HBM_ADDR_W-HBM_LINE_ADDR_W];
  end

  // ---------------------------------------------------------------------------
  // Table size
  // ---------------------------------------------------------------------------

  // The size register is clamped to its range and to the fingerprint store,
  // and the mask is registered because it feeds the request inputs.
  logic        [        4:0] bucket_bits;
  logic        [    BBU-1:0] bucket_mask;
  logic        [CLEAR_W-1:0] fp_rows_used;
  hd_ctx_req_t               look_req;
  hd_ftab_wb_t               wb_req;

  always_comb begin
    bucket_bits = cfg.table_bucket_bits;
    if (bucket_bits < 5'(TABLE_BUCKET_BITS_MIN)) begin
      bucket_bits = 5'(TABLE_BUCKET_BITS_MIN);
    end else if (bucket_bits > 5'(FP_BUCKET_BITS)) begin
      bucket_bits = 5'(FP_BUCKET_BITS);
    end
  end

  always_ff @(posedge clk) begin
    bucket_mask  <= BBU'((64'd1 << bucket_bits) - 64'd1);
    fp_rows_used <= CLEAR_W'(1) << (bucket_bits - 5'd4);
  end

  always_comb begin
    look_req         = ctx_req.req;
    look_req.bucket1 = ctx_req.req.bucket1 & bucket_mask;
    look_req.bucket2 = ctx_req.req.bucket2 & bucket_mask;
    wb_req           = wb.req;
    wb_req.bucket1   = wb.req.bucket1 & bucket_mask;
    wb_req.bucket2   = wb.req.bucket2 & bucket_mask;
  end

  // ---------------------------------------------------------------------------
  // Internal nets
  // ---------------------------------------------------------------------------

  // lookup front end
  logic                                          look_idle;
  logic             [        LOCKS-1:0]          lock_valid;
  logic             [        LOCKS-1:0][BBU-1:0] lock_bucket;
  logic             [          BBU-1:0]          query_bucket;
  logic                                          query_busy;
  logic                                          look_fp_valid;
  logic                                          look_fp_ready;
  logic             [          BBU-1:0]          look_fp_a;
  logic             [          BBU-1:0]          look_fp_b;
  logic             [       META_W-1:0]          look_fp_id;
  logic                                          look_half_valid;
  logic                                          look_half_ready;
  logic                                          info_write;
  logic             [     LOOKUP_W-1:0]          info_lookup;
  hd_ctx_req_t                                   info_req;
  logic                                          join_write;
  logic             [     LOOKUP_W-1:0]          join_lookup;
  logic                                          join_half_hit;
  ftab_half_entry_t                              join_half_entry;
  ftab_token_e                                   join_token;
  logic                                          join_token_valid;
  logic             [              2:0]          join_reads;
  logic                                          free_valid;
  logic                                          second_valid;
  logic             [     LOOKUP_W-1:0]          second_lookup;
  logic                                          second_state;
  logic             [  CANDIDATE_W-1:0]          second_candidate;
  logic             [     LOOKUP_W-1:0]          free_lookup;
  logic             [      LOOKUPS-1:0]          free_mask;
  logic                                          issue_valid;
  logic             [        TAG_W-1:0]          issue_tag;
  logic             [     LOOKUP_W-1:0]          issue_lookup;
  logic             [  CANDIDATE_W-1:0]          issue_candidate;
  ftab_read_e                                    issue_kind;
  logic                                          tag_return;
  logic             [        TAG_W-1:0]          tag_return_tag;

  // fingerprints
  logic                                          fp_read_valid;
  logic                                          fp_read_ready;
  logic             [          BBU-1:0]          fp_read_a;
  logic             [          BBU-1:0]          fp_read_b;
  logic             [      FP_ID_W-1:0]          fp_read_id;
  logic                                          fp_result_valid;
  logic             [              7:0]          fp_result_a;
  logic             [              7:0]          fp_result_b;
  logic             [      FP_ID_W-1:0]          fp_result_id;
  logic                                          fp_write_valid;
  logic             [            BBU:0]          fp_write_slot;
  logic             [         FP_W-1:0]          fp_write_fp;
  logic                                          fp_clear_valid;

  // half-open table
  logic                                          half_valid;
  logic                                          half_ready;
  ftab_half_op_e                                 half_kind;
  ftab_half_req_e                                half_requester;
  logic             [HALF_SET_BITS-1:0]          half_set;
  ftab_half_entry_t                              half_entry;
  logic             [              1:0]          half_way;
  logic                                          half_result_valid;
  logic                                          half_result_hit;
  ftab_half_entry_t                              half_result_entry;
  logic                                          half_take_valid;
  logic                                          half_take_hit;
  logic                                          half_queue_valid;
  logic             [HALF_SET_BITS+1:0]          half_queue_way;
  // An operation is seen by every later one from its acceptance, so the
  // completions of the half-open table are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                          half_done_valid;
  ftab_half_req_e                                half_done_requester;
  /* verilator lint_on UNUSEDSIGNAL */

  // write-back operations
  logic                                          op_idle;
  logic                                          op_fp_valid;
  logic             [   OP_FP_ID_W-1:0]          op_fp_id;
  logic             [          BBU-1:0]          op_fp_a;
  logic             [          BBU-1:0]          op_fp_b;
  logic                                          op_mem_valid;
  logic                                          op_mem_ready;
  hd_mem_req_t                                   op_mem_req;
  logic                                          op_half_valid;
  ftab_half_op_e                                 op_half_kind;
  logic             [HALF_SET_BITS-1:0]          op_half_set;
  ftab_half_entry_t                              op_half_entry;
  logic             [       SLOT_W-1:0]          resid_slot;
  logic                                          resid_busy;
  logic                                          op_cell_update;
  logic                                          op_event_valid;
  logic                                          op_event_ready;
  hd_event_t                                     op_event;

  // delivery side effects
  logic                                          reuse_valid;
  logic                                          reuse_ready;
  hd_mem_req_t                                   reuse_req;
  logic                                          drop_valid;
  logic                                          drop_ready;
  hd_key_t                                       drop_key;
  // the set index is the low bits of the flow ID
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [    FLOW_ID_W-1:0]          drop_flow_id;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                          dlv_event_valid;
  logic                                          dlv_event_ready;
  hd_event_t                                     dlv_event;

  // tasks by slot
  logic                                          task_idle;
  logic             [ SLOT_SOURCES-1:0]          task_valid;
  logic             [ SLOT_SOURCES-1:0]          task_ready;
  hd_slot_task_t    [ SLOT_SOURCES-1:0]          task_req;
  logic                                          task_mem_valid;
  logic                                          task_mem_ready;
  hd_mem_req_t                                   task_mem_req;
  logic                                          task_control_valid;
  logic                                          task_control_granted;
  logic                                          task_control_ready;
  hd_lookup_t                                    task_control_req;

  // retries of parked contexts
  logic                                          take_valid;
  logic                                          take_ready;
  logic             [HALF_SET_BITS-1:0]          take_set;
  logic             [              1:0]          take_way;
  logic                                          retry_valid;
  logic                                          retry_ready;
  hd_lookup_t                                    retry_req;

  // table clear
  typedef enum logic [1:0] {
    CLEAR_IDLE,
    CLEAR_DRAIN,
    CLEAR_SWEEP
  } clear_state_e;

  localparam logic [CLEAR_W-1:0] HALF_ROWS = CLEAR_W'(1) << HALF_SET_BITS;

  clear_state_e               clear_state;
  logic         [CLEAR_W-1:0] clear_row;
  logic         [CLEAR_W-1:0] clear_rows;
  logic                       clear_step;
  logic                       half_clear_valid;

  // table port responses by tag group
  logic                       table_rsp_op;
  logic                       table_rsp_task;

  for (genvar source = 0; source < SLOT_SOURCES; source++) begin : g_task_source
    assign task_valid[source] = slot_task[source].valid;
    assign task_req[source] = slot_task[source].req;
    assign slot_task[source].ready = task_ready[source];
  end

  // ---------------------------------------------------------------------------
  // Lookup and delivery
  // ---------------------------------------------------------------------------

  hd_ftab_look #(
      .LOCKS(LOCKS)
  ) u_look (
      .clk              (clk),
      .rst_n            (rst_n),
      .table_line_base  (table_line_base),
      .hold             (hold),
      .idle             (look_idle),
      .req_valid        (ctx_req.valid),
      .req_ready        (ctx_req.ready),
      .req              (look_req),
      .lock_valid       (lock_valid),
      .lock_bucket      (lock_bucket),
      .query_bucket     (query_bucket),
      .query_busy       (query_busy),
      .fp_read_valid    (look_fp_valid),
      .fp_read_ready    (look_fp_ready),
      .fp_read_bucket_a (look_fp_a),
      .fp_read_bucket_b (look_fp_b),
      .fp_read_id       (look_fp_id),
      .fp_result_valid  (fp_result_valid && !fp_result_id[META_W]),
      .fp_result_a      (fp_result_a),
      .fp_result_b      (fp_result_b),
      .fp_result_id     (fp_result_id[META_W-1:0]),
      .half_valid       (look_half_valid),
      .half_ready       (look_half_ready),
      .half_result_valid(half_result_valid),
      .half_result_hit  (half_result_hit),
      .half_result_entry(half_result_entry),
      .info_write       (info_write),
      .info_lookup      (info_lookup),
      .info_req         (info_req),
      .join_write       (join_write),
      .join_lookup      (join_lookup),
      .join_half_hit    (join_half_hit),
      .join_half_entry  (join_half_entry),
      .join_token       (join_token),
      .join_token_valid (join_token_valid),
      .join_reads       (join_reads),
      .free_mask        (free_mask),
      .issue_valid      (issue_valid),
      .issue_tag        (issue_tag),
      .issue_lookup     (issue_lookup),
      .issue_candidate  (issue_candidate),
      .issue_kind       (issue_kind),
      .tag_return       (tag_return),
      .tag_return_tag   (tag_return_tag),
      .second_valid     (second_valid),
      .second_lookup    (second_lookup),
      .second_state     (second_state),
      .second_candidate (second_candidate),
      .mem_req_valid    (mem_ctx.req_valid),
      .mem_req_ready    (mem_ctx.req_ready),
      .mem_req          (mem_ctx.req)
  );

  hd_ftab_dlv u_dlv (
      .clk               (clk),
      .rst_n             (rst_n),
      .table_line_base   (table_line_base),
      .info_write        (info_write),
      .info_lookup       (info_lookup),
      .info_req          (info_req),
      .join_write        (join_write),
      .join_lookup       (join_lookup),
      .join_half_hit     (join_half_hit),
      .join_half_entry   (join_half_entry),
      .join_token        (join_token),
      .join_token_valid  (join_token_valid),
      .join_reads        (join_reads),
      .issue_valid       (issue_valid),
      .issue_tag         (issue_tag),
      .issue_lookup      (issue_lookup),
      .issue_candidate   (issue_candidate),
      .issue_kind        (issue_kind),
      .mem_rsp_valid     (mem_ctx.rsp_valid),
      .mem_rsp_ready     (mem_ctx.rsp_ready),
      .mem_rsp           (mem_ctx.rsp),
      .tag_return        (tag_return),
      .tag_return_tag    (tag_return_tag),
      .free_valid        (free_valid),
      .free_lookup       (free_lookup),
      .free_mask         (free_mask),
      .second_valid      (second_valid),
      .second_lookup     (second_lookup),
      .second_state      (second_state),
      .second_candidate  (second_candidate),
      .dlv_valid         (ctx_dlv.valid),
      .dlv               (ctx_dlv.dlv),
      .reuse_valid       (reuse_valid),
      .reuse_ready       (reuse_ready),
      .reuse_req         (reuse_req),
      .drop_valid        (drop_valid),
      .drop_ready        (drop_ready),
      .drop_key          (drop_key),
      .drop_flow_id      (drop_flow_id),
      .event_valid       (dlv_event_valid),
      .event_ready       (dlv_event_ready),
      .event_rec         (dlv_event),
      .stat_half_open_hit(stat_half_open_hit),
      .stat_untracked    (stat_untracked)
  );

  // ---------------------------------------------------------------------------
  // Fingerprints: the write-back side reads first
  // ---------------------------------------------------------------------------

  assign fp_read_valid = op_fp_valid || look_fp_valid;
  assign fp_read_a = op_fp_valid ? op_fp_a : look_fp_a;
  assign fp_read_b = op_fp_valid ? op_fp_b : look_fp_b;
  assign fp_read_id = op_fp_valid ? {1'b1, META_W'(op_fp_id)} : {1'b0, look_fp_id};
  assign look_fp_ready = fp_read_ready && !op_fp_valid;

  hd_ftab_fp #(
      .ID_W          (FP_ID_W),
      .FP_BUCKET_BITS(FP_BUCKET_BITS)
  ) u_fp (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_valid   (fp_read_valid),
      .read_ready   (fp_read_ready),
      .read_bucket_a(fp_read_a),
      .read_bucket_b(fp_read_b),
      .read_id      (fp_read_id),
      .result_valid (fp_result_valid),
      .result_fp_a  (fp_result_a),
      .result_fp_b  (fp_result_b),
      .result_id    (fp_result_id),
      .write_valid  (fp_write_valid),
      .write_slot   (fp_write_slot),
      .write_fp     (fp_write_fp),
      .clear_valid  (fp_clear_valid),
      .clear_row    (clear_row[FP_ROW_W-1:0])
  );

  // ---------------------------------------------------------------------------
  // Half-open table: clear, write-back, dropped entries, retries, then lookups
  // ---------------------------------------------------------------------------

  // A retry's take goes ahead of a lookup, so the take's grant does not wait
  // on the lookup's admission and its bucket locks. Takes are one in 16
  // cycles at most.

  ftab_half_entry_t drop_entry;

  always_comb begin
    drop_entry              = '0;
    drop_entry.key_line.key = drop_key;
  end

  always_comb begin
    half_valid              = 1'b1;
    half_kind               = HALF_LOOKUP;
    half_requester          = HREQ_LOOKUP;
    half_set                = info_req.flow_id[HALF_SET_BITS-1:0];
    half_way                = take_way;
    half_entry              = '0;
    half_entry.key_line.key = info_req.key;
    if (half_clear_valid) begin
      half_kind      = HALF_CLEAR;
      half_requester = HREQ_CLEAR;
      half_set       = clear_row[HALF_SET_BITS-1:0];
    end else if (op_half_valid) begin
      half_kind      = op_half_kind;
      half_requester = HREQ_WBACK;
      half_set       = op_half_set;
      half_entry     = op_half_entry;
    end else if (drop_valid) begin
      half_kind      = HALF_DELETE;
      half_requester = HREQ_DLV;
      half_set       = drop_flow_id[HALF_SET_BITS-1:0];
      half_entry     = drop_entry;
    end else if (take_valid) begin
      half_kind      = HALF_TAKE;
      half_requester = HREQ_RETRY;
      half_set       = take_set;
    end else begin
      half_valid = look_half_valid;
    end
  end

  assign take_ready = half_ready && !half_clear_valid && !op_half_valid && !drop_valid;
  assign look_half_ready = take_ready && !take_valid;

  // Registered, because the time feeds the sweep's threshold subtract
  logic [TIME_W-1:0] half_time;
  logic [LOAD_W-1:0] half_load;

  always_ff @(posedge clk) begin
    half_time <= time_ns;
    half_load <= load_number;
  end

  assign drop_ready = half_ready && !half_clear_valid && !op_half_valid;

  hd_ftab_half #(
      .SET_BITS(HALF_SET_BITS)
  ) u_half (
      .clk           (clk),
      .rst_n         (rst_n),
      .op_valid      (half_valid),
      .op_ready      (half_ready),
      .op_kind       (half_kind),
      .op_requester  (half_requester),
      .op_set        (half_set),
      .op_way        (half_way),
      .op_entry      (half_entry),
      .sweep_time    (half_time),
      .sweep_timeout (cfg.timeout_closed),
      .load_number   (half_load),
      .result_valid  (half_result_valid),
      .result_hit    (half_result_hit),
      .result_entry  (half_result_entry),
      .take_valid    (half_take_valid),
      .take_hit      (half_take_hit),
      .queue_valid   (half_queue_valid),
      .queue_way     (half_queue_way),
      .refused       (stat_park_refused),
      .done_valid    (half_done_valid),
      .done_requester(half_done_requester)
  );

  // ---------------------------------------------------------------------------
  // Retries of parked contexts
  // ---------------------------------------------------------------------------

  hd_ftab_park #(
      .SET_BITS(HALF_SET_BITS)
  ) u_park (
      .clk          (clk),
      .rst_n        (rst_n),
      .hold         (hold),
      .time_ns      (half_time),
      .refusal      (stat_refused_insert),
      .queue_valid  (half_queue_valid),
      .queue_way    (half_queue_way),
      .take_valid   (take_valid),
      .take_ready   (take_ready),
      .take_set     (take_set),
      .take_way     (take_way),
      .take_done    (half_take_valid),
      .take_hit     (half_take_hit),
      .take_entry   (half_result_entry),
      .control_valid(retry_valid),
      .control_ready(retry_ready),
      .control_req  (retry_req)
  );

  // ---------------------------------------------------------------------------
  // Write-back operations and residency
  // ---------------------------------------------------------------------------

  hd_ftab_op #(
      .HALF_SET_BITS(HALF_SET_BITS),
      .LOCKS        (LOCKS)
  ) u_op (
      .clk             (clk),
      .rst_n           (rst_n),
      .table_line_base (table_line_base),
      .hold            (hold),
      .idle            (op_idle),
      .wb_valid        (wb.req_valid),
      .wb_ready        (wb.req_ready),
      .wb_req          (wb_req),
      .rsp_valid       (wb.rsp_valid),
      .rsp             (wb.rsp),
      .fp_read_valid   (op_fp_valid),
      .fp_read_ready   (fp_read_ready),
      .fp_read_bucket_a(op_fp_a),
      .fp_read_bucket_b(op_fp_b),
      .fp_read_id      (op_fp_id),
      .fp_result_valid (fp_result_valid && fp_result_id[META_W]),
      .fp_result_id    (fp_result_id[OP_FP_ID_W-1:0]),
      .fp_result_a     (fp_result_a),
      .fp_result_b     (fp_result_b),
      .fp_write_valid  (fp_write_valid),
      .fp_write_slot   (fp_write_slot),
      .fp_write_fp     (fp_write_fp),
      .mem_req_valid   (op_mem_valid),
      .mem_req_ready   (op_mem_ready),
      .mem_req         (op_mem_req),
      .mem_rsp_valid   (mem_table.rsp_valid && table_rsp_op),
      .mem_rsp         (mem_table.rsp),
      .half_valid      (op_half_valid),
      .half_ready      (half_ready && !half_clear_valid),
      .half_kind       (op_half_kind),
      .half_set        (op_half_set),
      .half_entry      (op_half_entry),
      .lock_valid      (lock_valid),
      .lock_bucket     (lock_bucket),
      .query_bucket    (query_bucket),
      .query_busy      (query_busy),
      .resid_slot      (resid_slot),
      .resid_busy      (resid_busy),
      .cell_update     (op_cell_update),
      .note_valid      (slot_note.valid),
      .note_ready      (slot_note.ready),
      .note            (slot_note.note),
      .note_stamp      (slot_note.stamp),
      .event_valid     (op_event_valid),
      .event_ready     (op_event_ready),
      .event_rec       (op_event),
      .stat_insert     (stat_insert),
      .stat_remove     (stat_remove),
      .stat_table_full (stat_table_full),
      .stat_refused    (stat_refused_insert)
  );

  hd_ftab_resid u_resid (
      .clk           (clk),
      .rst_n         (rst_n),
      .dlv_update    (ctx_dlv.valid),
      .dlv_engine    (ctx_dlv.dlv.engine),
      .dlv_cell      (ctx_dlv.dlv.cell_index),
      .dlv_slot_valid(ctx_dlv.dlv.slot_valid),
      .dlv_slot      (ctx_dlv.dlv.slot),
      .wb_update     (op_cell_update),
      .wb_engine     (wb.rsp.engine),
      .wb_cell       (wb.rsp.cell_index),
      .wb_slot_valid (wb.rsp.slot_valid),
      .wb_slot       (wb.rsp.slot),
      .query_slot    (resid_slot),
      .query_resident(resid_busy)
  );

  // ---------------------------------------------------------------------------
  // Tasks by slot
  // ---------------------------------------------------------------------------

  hd_ftab_task #(
      .SOURCES(SLOT_SOURCES)
  ) u_task (
      .clk            (clk),
      .rst_n          (rst_n),
      .table_line_base(table_line_base),
      .hold           (hold),
      .idle           (task_idle),
      .task_valid     (task_valid),
      .task_ready     (task_ready),
      .task_req       (task_req),
      .mem_req_valid  (task_mem_valid),
      .mem_req_ready  (task_mem_ready),
      .mem_req        (task_mem_req),
      .mem_rsp_valid  (mem_table.rsp_valid && table_rsp_task),
      .mem_rsp        (mem_table.rsp),
      .control_valid  (task_control_valid),
      .control_granted(task_control_granted),
      .control_ready  (task_control_ready),
      .control_req    (task_control_req),
      .done_valid     (ctl_done.valid),
      .done           (ctl_done.done)
  );

  // ---------------------------------------------------------------------------
  // Control lookups: tasks by slot, then retries
  // ---------------------------------------------------------------------------

  logic control_locked;
  logic control_locked_retry;
  logic control_retry;

  // A lookup on the port keeps its grant until it is taken
  assign control_retry = control_locked ? control_locked_retry : !task_control_valid;
  assign control.valid = control_retry ? retry_valid : task_control_valid;
  assign control.req = control_retry ? retry_req : task_control_req;
  assign task_control_granted = !control_retry;
  assign task_control_ready = control.ready && !control_retry;
  assign retry_ready = control.ready && control_retry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      control_locked <= 1'b0;
    end else begin
      control_locked <= control.valid && !control.ready;
    end
    control_locked_retry <= control_retry;
  end

  // ---------------------------------------------------------------------------
  // Table port: write-back, then reuse writes, then tasks
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    TABLE_WBACK,
    TABLE_REUSE,
    TABLE_TASK
  } table_source_e;

  table_source_e table_pick;
  table_source_e table_source;
  table_source_e table_locked_source;
  logic          table_locked;

  always_comb begin
    if (op_mem_valid) begin
      table_pick = TABLE_WBACK;
    end else if (reuse_valid) begin
      table_pick = TABLE_REUSE;
    end else begin
      table_pick = TABLE_TASK;
    end
  end

  // A request on the port keeps its grant until it is taken
  assign table_source = table_locked ? table_locked_source : table_pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_locked <= 1'b0;
    end else begin
      table_locked <= mem_table.req_valid && !mem_table.req_ready;
    end
  end

  always_ff @(posedge clk) begin
    table_locked_source <= table_source;
  end

  always_comb begin
    case (table_source)
      TABLE_WBACK: begin
        mem_table.req_valid = op_mem_valid;
        mem_table.req       = op_mem_req;
      end
      TABLE_REUSE: begin
        mem_table.req_valid = reuse_valid;
        mem_table.req       = reuse_req;
      end
      default: begin
        mem_table.req_valid = task_mem_valid;
        mem_table.req       = task_mem_req;
      end
    endcase
  end

  assign op_mem_ready = mem_table.req_ready && (table_source == TABLE_WBACK);
  assign reuse_ready = mem_table.req_ready && (table_source == TABLE_REUSE);
  assign task_mem_ready = mem_table.req_ready && (table_source == TABLE_TASK);
  assign mem_table.rsp_ready = rst_n;
  assign table_rsp_op = (mem_table.rsp.tag[TAG_W-1-:2] == TAG_GROUP_WBACK) ||
      (mem_table.rsp.tag[TAG_W-1-:2] == TAG_GROUP_MOVER);
  assign table_rsp_task = mem_table.rsp.tag[TAG_W-1-:2] == TAG_GROUP_TASK;

  // ---------------------------------------------------------------------------
  // Events: table full, then reuse and lost entries
  // ---------------------------------------------------------------------------

  logic event_locked;
  logic event_locked_op;
  logic event_op;

  assign event_op = event_locked ? event_locked_op : op_event_valid;
  assign event_out.valid = event_op ? op_event_valid : dlv_event_valid;
  assign event_out.event_rec = event_op ? op_event : dlv_event;
  assign op_event_ready = event_out.ready && event_op;
  assign dlv_event_ready = event_out.ready && !event_op;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_locked <= 1'b0;
    end else begin
      event_locked <= event_out.valid && !event_out.ready;
    end
    event_locked_op <= event_op;
  end

  // ---------------------------------------------------------------------------
  // Table clear
  // ---------------------------------------------------------------------------

  assign hold = clear_state != CLEAR_IDLE;
  assign clear_busy = hold;
  assign half_clear_valid = (clear_state == CLEAR_SWEEP) && (clear_row < HALF_ROWS);
  assign fp_clear_valid = (clear_state == CLEAR_SWEEP) && (clear_row < fp_rows_used) && clear_step;
  assign clear_step = !half_clear_valid || half_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_state <= CLEAR_IDLE;
      clear_row   <= '0;
      clear_rows  <= '0;
    end else begin
      case (clear_state)
        CLEAR_IDLE: begin
          if (clear_start) begin
            clear_state <= CLEAR_DRAIN;
          end
        end
        CLEAR_DRAIN: begin
          clear_row  <= '0;
          clear_rows <= (fp_rows_used > HALF_ROWS) ? fp_rows_used : HALF_ROWS;
          if (op_idle && task_idle && look_idle) begin
            clear_state <= CLEAR_SWEEP;
          end
        end
        CLEAR_SWEEP: begin
          if (clear_step) begin
            clear_row <= clear_row + CLEAR_W'(1);
            if (clear_row == clear_rows - CLEAR_W'(1)) begin
              clear_state <= CLEAR_IDLE;
            end
          end
        end
        default: begin
          clear_state <= CLEAR_IDLE;
        end
      endcase
    end
  end

endmodule
