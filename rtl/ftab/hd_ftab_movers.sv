// =============================================================================
// hd_ftab_movers.sv: relocating inserts running side by side
// =============================================================================

module hd_ftab_movers #(
    parameter  int HALF_SET_BITS = 13,
    parameter  int BUSY          = 17,
    localparam int LOCKS         = hd_ftab_pkg::MOVER_LOCKS * hd_ftab_pkg::MOVERS,
    localparam int MW            = hd_ftab_pkg::MOVER_W,
    localparam int BBU           = hd_pkg::BUCKET_BITS
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                  [hd_pkg::HBM_LINE_ADDR_W-1:0]          table_line_base,
    output logic                                                         idle,
    // inserts from the head of the queue
    input  logic                                                         start,
    output logic                                                         start_ready,
    input  hd_pkg::hd_ftab_wb_t                                          start_op,
    // answers
    output logic                                                         done_valid,
    input  logic                                                         done_take,
    output hd_pkg::hd_ftab_wb_t                                          done_op,
    output logic                                                         done_slot_valid,
    output logic                                                         done_full,
    output logic                  [         hd_pkg::SLOT_W-1:0]          done_slot,
    // locks, and the buckets that the pipeline still works on
    output logic                  [                  LOCKS-1:0]          lock_valid,
    output logic                  [                  LOCKS-1:0][BBU-1:0] lock_bucket,
    input  logic                  [                   BUSY-1:0]          busy_valid,
    input  logic                  [                   BUSY-1:0][BBU-1:0] busy_bucket,
    // fingerprints
    output logic                                                         fp_read_valid,
    input  logic                                                         fp_read_ready,
    output logic                  [                    BBU-1:0]          fp_read_bucket_a,
    output logic                  [                    BBU-1:0]          fp_read_bucket_b,
    output logic                  [                     MW-1:0]          fp_read_mover,
    input  logic                                                         fp_result_valid,
    input  logic                  [                     MW-1:0]          fp_result_mover,
    input  logic                  [                        7:0]          fp_result_a,
    input  logic                  [                        7:0]          fp_result_b,
    output logic                                                         fp_write_valid,
    output logic                  [                      BBU:0]          fp_write_slot,
    output logic                  [           hd_pkg::FP_W-1:0]          fp_write_fp,
    // table port, the group of movers' responses only
    output logic                                                         mem_req_valid,
    input  logic                                                         mem_req_ready,
    output hd_pkg::hd_mem_req_t                                          mem_req,
    // the request is a key line that makes a notice
    output logic                                                         mem_req_note,
    input  logic                                                         note_room,
    input  logic                                                         mem_rsp_valid,
    input  hd_pkg::hd_mem_rsp_t                                          mem_rsp,
    // half-open removal
    output logic                                                         half_valid,
    input  logic                                                         half_ready,
    output logic                  [          HALF_SET_BITS-1:0]          half_set,
    output hd_pkg::hd_key_t                                              half_key,
    // lookups in flight and residency
    output logic                  [                    BBU-1:0]          query_bucket,
    input  logic                                                         query_busy,
    output logic                  [         hd_pkg::SLOT_W-1:0]          resid_slot,
    input  logic                                                         resid_busy,
    // slot notices
    output logic                                                         note_valid,
    output hd_pkg::hd_slot_note_t                                        note,
    // table full
    output logic                                                         event_valid,
    input  logic                                                         event_ready,
    output hd_pkg::hd_event_t                                            event_rec,
    output logic                                                         stat_table_full
);
  import hd_pkg::*;
  import hd_ftab_pkg::*;

  // ---------------------------------------------------------------------------
  // Movers
  // ---------------------------------------------------------------------------

  logic          [MOVERS-1:0]                    mover_idle;
  logic          [MOVERS-1:0]                    mover_start;
  logic          [ LOCKS-1:0]                    mover_lock_valid;
  logic          [ LOCKS-1:0][          BBU-1:0] mover_lock_bucket;
  logic                                          start_held;
  logic          [    MW-1:0]                    start_held_pick;
  hd_ftab_wb_t                                   start_held_op;
  logic          [MOVERS-1:0]                    mover_fp_read_valid;
  logic          [MOVERS-1:0][          BBU-1:0] mover_fp_a;
  logic          [MOVERS-1:0][          BBU-1:0] mover_fp_b;
  logic          [MOVERS-1:0]                    mover_fp_ready;
  logic          [MOVERS-1:0]                    mover_fp_result;
  logic          [MOVERS-1:0]                    mover_fp_write;
  logic          [MOVERS-1:0][            BBU:0] mover_fp_slot;
  logic          [MOVERS-1:0][         FP_W-1:0] mover_fp;
  logic          [MOVERS-1:0]                    mover_mem_valid;
  hd_mem_req_t                                   mover_mem_req              [MOVERS];
  logic          [MOVERS-1:0]                    mover_port_busy;
  logic          [MOVERS-1:0]                    mover_mem_ready;
  logic          [MOVERS-1:0]                    mover_rsp_valid;
  logic          [MOVERS-1:0]                    mover_half_valid;
  logic          [MOVERS-1:0]                    mover_half_ready;
  logic          [MOVERS-1:0][HALF_SET_BITS-1:0] mover_half_set;
  hd_key_t                                       mover_half_key             [MOVERS];
  logic          [MOVERS-1:0]                    mover_note_valid;
  hd_slot_note_t                                 mover_note                 [MOVERS];
  logic          [MOVERS-1:0]                    mover_event_valid;
  logic          [MOVERS-1:0]                    mover_event_ready;
  hd_event_t                                     mover_event                [MOVERS];
  logic          [MOVERS-1:0]                    mover_done;
  logic          [MOVERS-1:0]                    mover_done_take;
  hd_ftab_wb_t                                   mover_done_op              [MOVERS];
  logic          [MOVERS-1:0]                    mover_slot_valid;
  logic          [MOVERS-1:0]                    mover_full;
  logic          [MOVERS-1:0][       SLOT_W-1:0] mover_slot;
  logic          [MOVERS-1:0]                    mover_table_full;
  logic          [MOVERS-1:0]                    mover_claiming;
  logic          [MOVERS-1:0]                    mover_claim_grant;
  logic          [MOVERS-1:0]                    mover_buckets_busy;
  logic          [MOVERS-1:0]                    mover_query_want;
  logic          [MOVERS-1:0]                    mover_query_grant;
  logic          [MOVERS-1:0][          BBU-1:0] mover_query_bucket;
  logic          [MOVERS-1:0][       SLOT_W-1:0] mover_resid_slot;
  logic          [MOVERS-1:0]                    mover_idle_port;
  logic          [MOVERS-1:0][       MOVERS-1:0] mover_older;
  logic          [MOVERS-1:0][          BBU-1:0] mover_work_a;
  logic          [MOVERS-1:0][          BBU-1:0] mover_work_b;
  logic          [MOVERS-1:0]                    mover_record_write;
  logic          [MOVERS-1:0][              2:0] mover_record_write_address;
  logic          [MOVERS-1:0]                    mover_record_request;
  logic          [MOVERS-1:0][              2:0] mover_record_read_address;
  logic          [MOVERS-1:0]                    mover_record_grant;
  logic          [LINE_W-1:0]                    record_read_data;

  for (genvar mover = 0; mover < MOVERS; mover++) begin : g_mover
    hd_ftab_slow #(
        .HALF_SET_BITS(HALF_SET_BITS)
    ) u_slow (
        .clk                 (clk),
        .rst_n               (rst_n),
        .mover               (MW'(mover)),
        .table_line_base     (table_line_base),
        .idle                (mover_idle_port[mover]),
        .start               (mover_start[mover]),
        .start_op            (start_held_op),
        .done                (mover_done[mover]),
        .done_take           (mover_done_take[mover]),
        .done_op             (mover_done_op[mover]),
        .done_slot_valid     (mover_slot_valid[mover]),
        .done_full           (mover_full[mover]),
        .done_slot           (mover_slot[mover]),
        .fp_read_valid       (mover_fp_read_valid[mover]),
        .fp_read_ready       (mover_fp_ready[mover]),
        .fp_read_bucket_a    (mover_fp_a[mover]),
        .fp_read_bucket_b    (mover_fp_b[mover]),
        .fp_result_valid     (mover_fp_result[mover]),
        .fp_result_a         (fp_result_a),
        .fp_result_b         (fp_result_b),
        .fp_write_valid      (mover_fp_write[mover]),
        .fp_write_slot       (mover_fp_slot[mover]),
        .fp_write_fp         (mover_fp[mover]),
        .mem_req_valid       (mover_mem_valid[mover]),
        .mem_req_ready       (mover_mem_ready[mover]),
        .mem_req             (mover_mem_req[mover]),
        .mem_rsp_valid       (mover_rsp_valid[mover]),
        .mem_rsp             (mem_rsp),
        .half_valid          (mover_half_valid[mover]),
        .half_ready          (mover_half_ready[mover]),
        .half_set            (mover_half_set[mover]),
        .half_key            (mover_half_key[mover]),
        .lock_valid          (mover_lock_valid[mover*MOVER_LOCKS+:MOVER_LOCKS]),
        .lock_bucket         (mover_lock_bucket[mover*MOVER_LOCKS+:MOVER_LOCKS]),
        .all_lock_valid      (lock_valid),
        .all_lock_bucket     (lock_bucket),
        .claiming            (mover_claiming[mover]),
        .claim_grant         (mover_claim_grant[mover]),
        .older               (mover_older[mover]),
        .work_bucket_a       (mover_work_a[mover]),
        .work_bucket_b       (mover_work_b[mover]),
        .buckets_busy        (mover_buckets_busy[mover]),
        .record_write        (mover_record_write[mover]),
        .record_write_address(mover_record_write_address[mover]),
        .record_read_request (mover_record_request[mover]),
        .record_read_address (mover_record_read_address[mover]),
        .record_read_grant   (mover_record_grant[mover]),
        .record_read_data    (record_read_data),
        .query_want          (mover_query_want[mover]),
        .query_grant         (mover_query_grant[mover]),
        .query_bucket        (mover_query_bucket[mover]),
        .query_busy          (query_busy),
        .resid_slot          (mover_resid_slot[mover]),
        .resid_busy          (resid_busy),
        .note_valid          (mover_note_valid[mover]),
        .note                (mover_note[mover]),
        .port_busy           (mover_port_busy[mover]),
        .event_valid         (mover_event_valid[mover]),
        .event_ready         (mover_event_ready[mover]),
        .event_rec           (mover_event[mover]),
        .stat_table_full     (mover_table_full[mover])
    );

    assign mover_idle[mover] = mover_idle_port[mover] && !mover_done[mover];
    assign mover_fp_result[mover] = fp_result_valid && (fp_result_mover == MW'(mover));
    assign mover_rsp_valid[mover] = mem_rsp_valid && (mem_rsp.tag[TAG_W-3-:MW] == MW'(mover));
  end

  assign stat_table_full = mover_table_full != '0;

  // ---------------------------------------------------------------------------
  // Start and claims
  // ---------------------------------------------------------------------------

  // An insert taken from the head waits one cycle in a register before its
  // mover starts, to keep the head's decision off the movers' enables. Its
  // buckets show as the mover's locks meanwhile, so the next head sees them.
  // A start is offered only over buckets that no mover holds, which the head
  // and the own-key retry check before they offer it.
  logic [    MW-1:0] start_pick;
  logic [MOVERS-1:0] start_free;
  logic              start_found;
  logic              claim_turn;

  always_comb begin
    start_free = mover_idle;
    if (start_held) begin
      start_free[start_held_pick] = 1'b0;
    end
  end

  hd_prio_enc #(
      .N(MOVERS)
  ) u_start_pick (
      .request(start_free),
      .index  (start_pick),
      .found  (start_found)
  );

  // Starts and claims take alternate cycles, so neither waits on the other's
  // decision in the same cycle
  assign start_ready = start_found && !claim_turn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_held <= 1'b0;
      claim_turn <= 1'b0;
    end else begin
      start_held <= start && start_ready;
      claim_turn <= !claim_turn;
    end
  end

  always_ff @(posedge clk) begin
    if (start && start_ready) begin
      start_held_pick <= start_pick;
      start_held_op   <= start_op;
    end
  end

  always_comb begin
    mover_start = '0;
    mover_start[start_held_pick] = start_held;
  end

  always_comb begin
    lock_valid  = mover_lock_valid;
    lock_bucket = mover_lock_bucket;
    if (start_held) begin
      lock_valid[start_held_pick*MOVER_LOCKS]    = 1'b1;
      lock_valid[start_held_pick*MOVER_LOCKS+1]  = 1'b1;
      lock_bucket[start_held_pick*MOVER_LOCKS]   = start_held_op.bucket1[BBU-1:0];
      lock_bucket[start_held_pick*MOVER_LOCKS+1] = start_held_op.bucket2[BBU-1:0];
    end
  end

  // Age order: the movers that were running when a mover started. A mover
  // that starts again is younger than every other.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mover_older <= '0;
    end else begin
      for (int mover = 0; mover < MOVERS; mover++) begin
        for (int other = 0; other < MOVERS; other++) begin
          if (mover_start[mover]) begin
            mover_older[mover][other] <= (other != mover) && !mover_idle[other];
          end else if (mover_start[other]) begin
            mover_older[mover][other] <= 1'b0;
          end
        end
      end
    end
  end

  // A mover waits until the work stage and the own-key places hold no slot in
  // the buckets it has just locked. Operations on locked buckets wait aside or
  // at the head, and an own-key insert whose read failed holds no bucket, so
  // only the newest locks need the check.
  always_comb begin
    for (int mover = 0; mover < MOVERS; mover++) begin
      mover_buckets_busy[mover] = 1'b0;
      for (int user = 0; user < BUSY; user++) begin
        if (busy_valid[user] && ((busy_bucket[user] == mover_work_a[mover]) ||
                                 (busy_bucket[user] == mover_work_b[mover]))) begin
          mover_buckets_busy[mover] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Victim records
  // ---------------------------------------------------------------------------

  // Each mover keeps two lines for each step of its chain. Responses come
  // one a cycle, so the writes never meet, and reads are granted one a cycle.
  localparam int RECORD_DEPTH = MOVERS * 2 * CANDIDATES;
  localparam int RECORD_AW = $clog2(RECORD_DEPTH);

  logic                 record_write;
  logic [RECORD_AW-1:0] record_write_address;
  logic                 record_read;
  logic [RECORD_AW-1:0] record_read_address;
  logic [       MW-1:0] record_pick;

  always_comb begin
    record_write         = 1'b0;
    record_write_address = '0;
    for (int mover = 0; mover < MOVERS; mover++) begin
      if (mover_record_write[mover]) begin
        record_write         = 1'b1;
        record_write_address = {MW'(mover), mover_record_write_address[mover]};
      end
    end
  end

  hd_prio_enc #(
      .N(MOVERS)
  ) u_record_pick (
      .request(mover_record_request),
      .index  (record_pick),
      .found  (record_read)
  );

  assign record_read_address = {record_pick, mover_record_read_address[record_pick]};

  always_comb begin
    mover_record_grant = '0;
    mover_record_grant[record_pick] = record_read;
  end

  hd_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(RECORD_DEPTH)
  ) u_records (
      .clk          (clk),
      .write_enable (record_write),
      .write_address(record_write_address),
      .write_data   (mem_rsp.data),
      .read_enable  (record_read),
      .read_address (record_read_address),
      .read_data    (record_read_data)
  );

  // Claims of an alternate bucket, one a cycle and never beside a start, so
  // no two chains take one bucket. A start waiting in the register shows as
  // locks, which the claim compares.
  always_comb begin
    logic earlier;
    earlier = !claim_turn;
    for (int mover = 0; mover < MOVERS; mover++) begin
      mover_claim_grant[mover] = mover_claiming[mover] && !earlier;
      earlier = earlier || mover_claiming[mover];
    end
  end

  // ---------------------------------------------------------------------------
  // Lookups in flight and residency, one mover at a time
  // ---------------------------------------------------------------------------

  logic          query_held;
  logic [MW-1:0] query_owner;
  logic          query_found;
  logic [MW-1:0] query_pick;

  hd_prio_enc #(
      .N(MOVERS)
  ) u_query_pick (
      .request(mover_query_want),
      .index  (query_pick),
      .found  (query_found)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      query_held <= 1'b0;
    end else if (query_held) begin
      query_held <= mover_query_want[query_owner];
    end else begin
      query_held <= query_found;
    end
  end

  always_ff @(posedge clk) begin
    if (!query_held) begin
      query_owner <= query_pick;
    end
  end

  always_comb begin
    mover_query_grant = '0;
    if (query_held) begin
      mover_query_grant[query_owner] = mover_query_want[query_owner];
    end
  end

  assign query_bucket = query_held ? mover_query_bucket[query_owner] : '0;
  assign resid_slot   = mover_resid_slot[query_owner];

  // ---------------------------------------------------------------------------
  // Table port
  // ---------------------------------------------------------------------------

  // The movers' requests pass one register on the way to the port, which
  // keeps the arbiter and the record mux off the port's ready path. The
  // fingerprint write and the notice of a key line go with it and take effect
  // when the port takes the line. A key line is offered only with room for its
  // notice, and no other notice can be pushed while it is offered.
  logic          [MOVERS-1:0] mem_found_mask;
  logic                       mem_found;
  logic          [    MW-1:0] mem_pick;
  logic                       out_valid;
  logic                       out_load;
  logic                       out_take;
  logic          [    MW-1:0] out_owner;
  hd_mem_req_t                out_req;
  logic                       out_fp_write;
  logic          [     BBU:0] out_fp_slot;
  logic          [  FP_W-1:0] out_fp;
  logic                       out_note;
  hd_slot_note_t              out_note_record;

  assign mem_found_mask = mover_mem_valid;

  hd_prio_enc #(
      .N(MOVERS)
  ) u_mem_pick (
      .request(mem_found_mask),
      .index  (mem_pick),
      .found  (mem_found)
  );

  assign mem_req_valid = out_valid && (!out_note || note_room);
  assign mem_req       = out_req;
  assign mem_req_note  = out_note;
  assign out_take      = mem_req_valid && mem_req_ready;
  assign out_load      = mem_found && (!out_valid || out_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (out_load) begin
      out_valid <= 1'b1;
    end else if (out_take) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_owner       <= mem_pick;
      out_req         <= mover_mem_req[mem_pick];
      out_fp_write    <= mover_fp_write[mem_pick];
      out_fp_slot     <= mover_fp_slot[mem_pick];
      out_fp          <= mover_fp[mem_pick];
      out_note        <= mover_note_valid[mem_pick];
      out_note_record <= mover_note[mem_pick];
    end
  end

  always_comb begin
    for (int mover = 0; mover < MOVERS; mover++) begin
      mover_mem_ready[mover] = out_load && (mem_pick == MW'(mover));
      mover_port_busy[mover] = out_valid && (out_owner == MW'(mover));
    end
  end

  // Fingerprint writes and notices, as the port takes their key lines
  assign fp_write_valid = out_take && out_fp_write;
  assign fp_write_slot  = out_fp_slot;
  assign fp_write_fp    = out_fp;
  assign note_valid     = out_take && out_note;
  assign note           = out_note_record;

  assign idle           = (mover_idle == '1) && !out_valid && !start_held;

  // ---------------------------------------------------------------------------
  // Fingerprint port
  // ---------------------------------------------------------------------------

  logic [MW-1:0] fp_pick;

  hd_prio_enc #(
      .N(MOVERS)
  ) u_fp_pick (
      .request(mover_fp_read_valid),
      .index  (fp_pick),
      .found  (fp_read_valid)
  );

  assign fp_read_bucket_a = mover_fp_a[fp_pick];
  assign fp_read_bucket_b = mover_fp_b[fp_pick];
  assign fp_read_mover    = fp_pick;

  always_comb begin
    for (int mover = 0; mover < MOVERS; mover++) begin
      mover_fp_ready[mover] = fp_read_ready && (fp_pick == MW'(mover));
    end
  end

  // ---------------------------------------------------------------------------
  // Half-open removals and events
  // ---------------------------------------------------------------------------

  logic          half_found;
  logic [MW-1:0] half_pick;
  logic          half_held;
  logic [MW-1:0] half_owner;
  logic [MW-1:0] half_owner_held;

  hd_prio_enc #(
      .N(MOVERS)
  ) u_half_pick (
      .request(mover_half_valid),
      .index  (half_pick),
      .found  (half_found)
  );

  assign half_owner = half_held ? half_owner_held : half_pick;
  assign half_valid = half_held || half_found;
  assign half_set   = mover_half_set[half_owner];
  assign half_key   = mover_half_key[half_owner];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_held <= 1'b0;
    end else begin
      half_held <= half_valid && !half_ready;
    end
    half_owner_held <= half_owner;
  end

  always_comb begin
    for (int mover = 0; mover < MOVERS; mover++) begin
      mover_half_ready[mover] = half_ready && (half_owner == MW'(mover));
    end
  end

  logic          event_found;
  logic [MW-1:0] event_pick;
  logic          event_held;
  logic [MW-1:0] event_owner;
  logic [MW-1:0] event_owner_held;

  hd_prio_enc #(
      .N(MOVERS)
  ) u_event_pick (
      .request(mover_event_valid),
      .index  (event_pick),
      .found  (event_found)
  );

  assign event_owner = event_held ? event_owner_held : event_pick;
  assign event_valid = event_held || event_found;
  assign event_rec   = mover_event[event_owner];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_held <= 1'b0;
    end else begin
      event_held <= event_valid && !event_ready;
    end
    event_owner_held <= event_owner;
  end

  always_comb begin
    for (int mover = 0; mover < MOVERS; mover++) begin
      mover_event_ready[mover] = event_ready && (event_owner == MW'(mover));
    end
  end

  // ---------------------------------------------------------------------------
  // Answers
  // ---------------------------------------------------------------------------

  logic [MW-1:0] done_pick;

  hd_prio_enc #(
      .N(MOVERS)
  ) u_done_pick (
      .request(mover_done),
      .index  (done_pick),
      .found  (done_valid)
  );

  assign done_op         = mover_done_op[done_pick];
  assign done_slot_valid = mover_slot_valid[done_pick];
  assign done_full       = mover_full[done_pick];
  assign done_slot       = mover_slot[done_pick];

  always_comb begin
    for (int mover = 0; mover < MOVERS; mover++) begin
      mover_done_take[mover] = done_take && (done_pick == MW'(mover));
    end
  end

endmodule
