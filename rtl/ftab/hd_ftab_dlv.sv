// =============================================================================
// hd_ftab_dlv.sv: record compare, delivery buffer and context delivery
// =============================================================================

// Read lines come back in any order. The context tag of a line names its
// lookup and candidate, the line is compared with the lookup's key, and only
// the lines of the matching candidate are kept, in the delivery buffer at the
// lookup's index. The tag is returned as its last line is stored. A lookup
// ends as a token: at once when it read nothing, or with the last line of its
// last read. Tokens leave one per cycle, and the lookup index is free again in
// the cycle its token leaves.
module hd_ftab_dlv (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                          [hd_pkg::HBM_LINE_ADDR_W-1:0] table_line_base,
    // requests and join results
    input  logic                                                        info_write,
    input  logic                          [  hd_ftab_pkg::LOOKUP_W-1:0] info_lookup,
    input  hd_pkg::hd_ctx_req_t                                         info_req,
    input  logic                                                        join_write,
    input  logic                          [  hd_ftab_pkg::LOOKUP_W-1:0] join_lookup,
    input  logic                                                        join_half_hit,
    input  hd_ftab_pkg::ftab_half_entry_t                               join_half_entry,
    input  hd_ftab_pkg::ftab_token_e                                    join_token,
    input  logic                                                        join_token_valid,
    input  logic                          [                        2:0] join_reads,
    // reads issued under a context tag
    input  logic                                                        issue_valid,
    input  logic                          [          hd_pkg::TAG_W-1:0] issue_tag,
    input  logic                          [  hd_ftab_pkg::LOOKUP_W-1:0] issue_lookup,
    input  logic                          [hd_ftab_pkg::CANDIDATE_W-1:0] issue_candidate,
    input  hd_ftab_pkg::ftab_read_e                                     issue_kind,
    // context read responses
    input  logic                                                        mem_rsp_valid,
    output logic                                                        mem_rsp_ready,
    input  hd_pkg::hd_mem_rsp_t                                         mem_rsp,
    // tag and lookup return
    output logic                                                        tag_return,
    output logic                          [          hd_pkg::TAG_W-1:0] tag_return_tag,
    output logic                                                        free_valid,
    output logic                          [  hd_ftab_pkg::LOOKUP_W-1:0] free_lookup,
    output logic                          [   hd_ftab_pkg::LOOKUPS-1:0] free_mask,
    output logic                                                        second_valid,
    output logic                          [  hd_ftab_pkg::LOOKUP_W-1:0] second_lookup,
    output logic                                                        second_state,
    output logic                          [hd_ftab_pkg::CANDIDATE_W-1:0] second_candidate,
    // delivery
    output logic                                                        dlv_valid,
    output hd_pkg::hd_ctx_dlv_t                                         dlv,
    // port reuse and lost half-open entries
    output logic                                                        reuse_valid,
    input  logic                                                        reuse_ready,
    output hd_pkg::hd_mem_req_t                                         reuse_req,
    output logic                                                        drop_valid,
    input  logic                                                        drop_ready,
    output hd_pkg::hd_key_t                                             drop_key,
    output logic                          [      hd_pkg::FLOW_ID_W-1:0] drop_flow_id,
    output logic                                                        event_valid,
    input  logic                                                        event_ready,
    output hd_pkg::hd_event_t                                           event_rec,
    // statistics
    output logic                                                        stat_half_open_hit,
    output logic                                                        stat_untracked
);
  import hd_pkg::*;
  import hd_ftab_pkg::*;

  localparam int BBU = BUCKET_BITS;
  localparam int SIDE_DEPTH = 9;
  localparam int SIDE_COUNT_W = $clog2(SIDE_DEPTH + 1);
  localparam int TOKEN_W = LOOKUP_W + $bits(ftab_token_e);

  // Created time: bytes 2 to 9 of the key line
  localparam logic [LINE_BYTES-1:0] CREATED_STROBE = LINE_BYTES'(64'h3FC);

  // ---------------------------------------------------------------------------
  // Per-lookup request storage
  // ---------------------------------------------------------------------------

  logic                   key_read;
  logic    [LOOKUP_W-1:0] key_read_lookup;
  hd_key_t                key_read_data;

  hd_ram_1r1w #(
      .WIDTH($bits(hd_key_t)),
      .DEPTH(LOOKUPS)
  ) u_keys (
      .clk          (clk),
      .write_enable (info_write),
      .write_address(info_lookup),
      .write_data   (info_req.key),
      .read_enable  (key_read),
      .read_address (key_read_lookup),
      .read_data    (key_read_data)
  );

  logic                       token_pop;
  logic        [LOOKUP_W-1:0] token_lookup;
  logic        [ LOOKUPS-1:0] token_select;
  hd_ctx_req_t                info_data;

  hd_ram_1r1w #(
      .WIDTH($bits(hd_ctx_req_t)),
      .DEPTH(LOOKUPS)
  ) u_info (
      .clk          (clk),
      .write_enable (info_write),
      .write_address(info_lookup),
      .write_data   (info_req),
      .read_enable  (token_pop),
      .read_address (token_lookup),
      .read_data    (info_data)
  );

  logic [HALF_ENTRY_W:0] half_data;

  hd_ram_1r1w #(
      .WIDTH(HALF_ENTRY_W + 1),
      .DEPTH(LOOKUPS)
  ) u_half (
      .clk          (clk),
      .write_enable (join_write),
      .write_address(join_lookup),
      .write_data   ({join_half_hit, join_half_entry}),
      .read_enable  (token_pop),
      .read_address (token_lookup),
      .read_data    (half_data)
  );

  // ---------------------------------------------------------------------------
  // Context tags: lookup and candidate of each read
  // ---------------------------------------------------------------------------

  logic [CTX_TAGS-1:0][   LOOKUP_W-1:0] tag_lookup;
  logic [CTX_TAGS-1:0][CANDIDATE_W-1:0] tag_candidate;
  ftab_read_e [CTX_TAGS-1:0]            tag_kind;

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      tag_lookup[issue_tag]    <= issue_lookup;
      tag_candidate[issue_tag] <= issue_candidate;
      tag_kind[issue_tag]      <= issue_kind;
    end
  end

  // ---------------------------------------------------------------------------
  // Response compare
  // ---------------------------------------------------------------------------

  // Records are compared and copied by field, so parts of them go unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           stage1_valid;
  hd_mem_rsp_t                    stage1_rsp;
  logic                           stage2_valid;
  hd_mem_rsp_t                    stage2_rsp;
  logic                           stage2_match;
  logic        [   LOOKUP_W-1:0] stage2_lookup;
  logic        [CANDIDATE_W-1:0] stage2_candidate;
  ftab_read_e                     stage2_kind;
  logic                           stage3_valid;
  hd_mem_rsp_t                    stage3_rsp;
  logic                           stage3_match;
  logic        [   LOOKUP_W-1:0] stage3_lookup;
  logic        [    LOOKUPS-1:0] stage3_select;
  logic        [CANDIDATE_W-1:0] stage3_candidate;
  ftab_read_e                     stage3_kind;
  hd_key_line_t                   stage2_line;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mem_rsp_ready = rst_n;
  assign key_read = stage1_valid;
  assign key_read_lookup = tag_lookup[stage1_rsp.tag];
  assign stage2_line = stage2_rsp.data;
  assign stage2_match = (stage2_line.key == key_read_data) && stage2_line.flags[KEY_LINE_VALID] &&
      !stage2_rsp.error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      stage2_valid <= 1'b0;
      stage3_valid <= 1'b0;
    end else begin
      stage1_valid <= mem_rsp_valid;
      stage2_valid <= stage1_valid;
      stage3_valid <= stage2_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage1_rsp       <= mem_rsp;
    stage2_rsp       <= stage1_rsp;
    stage2_lookup    <= key_read_lookup;
    stage2_candidate <= tag_candidate[stage1_rsp.tag];
    stage2_kind      <= tag_kind[stage1_rsp.tag];
    stage3_rsp       <= stage2_rsp;
    stage3_match     <= stage2_match;
    stage3_lookup    <= stage2_lookup;
    stage3_select    <= LOOKUPS'(1) << stage2_lookup;
    stage3_candidate <= stage2_candidate;
    stage3_kind      <= stage2_kind;
  end

  // Key match per tag, group state per lookup
  logic [CTX_TAGS-1:0]                  key_pending;
  logic [ LOOKUPS-1:0]                  found;
  logic [ LOOKUPS-1:0]                  read_error;
  logic [ LOOKUPS-1:0]                  retried;
  logic [ LOOKUPS-1:0]                  state_asked;
  logic [ LOOKUPS-1:0]                  whole;
  logic [ LOOKUPS-1:0][CANDIDATE_W-1:0] found_candidate;
  logic [ LOOKUPS-1:0][            2:0] reads_done;
  logic [ LOOKUPS-1:0][            2:0] reads_total;
  logic [    TAG_W-1:0]                 tag3;
  logic                                 key_line3;
  logic                                 state_line3;
  logic                                 group_done;
  logic                                 group_failed;
  logic                                 group_again;
  logic                                 group_state;
  logic                                 stage_key_write;
  logic                                 stage_state_write;
  logic                                 stage_key_found;
  logic                                 chosen_found;
  logic                                 chosen_error;
  logic                                 chosen_retried;
  logic                                 chosen_asked;
  logic [CANDIDATE_W-1:0]               chosen_candidate;
  logic [            2:0]               chosen_done;
  logic [            2:0]               chosen_total;

  // The response's lookup state is read through a decoded copy of its
  // lookup, as in delivery stage 1
  always_comb begin
    chosen_found     = 1'b0;
    chosen_error     = 1'b0;
    chosen_retried   = 1'b0;
    chosen_asked     = 1'b0;
    chosen_candidate = '0;
    chosen_done      = '0;
    chosen_total     = '0;
    for (int lookup = 0; lookup < LOOKUPS; lookup++) begin
      if (stage3_select[lookup]) begin
        chosen_found     |= found[lookup];
        chosen_error     |= read_error[lookup];
        chosen_retried   |= retried[lookup];
        chosen_asked     |= state_asked[lookup];
        chosen_candidate |= found_candidate[lookup];
        chosen_done      |= reads_done[lookup];
        chosen_total     |= reads_total[lookup];
      end
    end
  end

  assign tag3 = stage3_rsp.tag;
  assign key_line3 = stage3_valid && (stage3_rsp.index == 2'd0) && (stage3_kind != READ_STATE);
  assign state_line3 = stage3_valid &&
      ((stage3_rsp.index == 2'd1) || (stage3_kind == READ_STATE));
  assign stage_key_write = key_line3 && stage3_match;
  assign stage_key_found = stage_key_write && (stage3_kind == READ_KEY);
  assign stage_state_write = state_line3 && ((stage3_kind == READ_STATE) || key_pending[tag3]);
  assign group_done = stage3_valid && stage3_rsp.last &&
      ((chosen_done + 3'd1) == chosen_total);
  assign tag_return = stage3_valid && stage3_rsp.last;
  assign tag_return_tag = tag3;

  // A lookup whose reads failed without finding its key reads the key lines
  // of its candidates once more, because a record that a failed read could
  // not show would otherwise come back at the flow's next lookup. A key line
  // that matches is followed by a read of its state line alone, since a
  // poisoned state line fails the whole read of both lines. The lookup is
  // then delivered untracked, with the slot when its key was found.
  assign group_failed = (chosen_error || stage3_rsp.error) &&
      !(chosen_found || stage_state_write || stage_key_found);
  assign group_again = group_done && group_failed && !chosen_retried;
  assign group_state = group_done && chosen_retried && !chosen_asked &&
      (chosen_found || stage_key_found);
  assign second_valid = group_again || group_state;
  assign second_lookup = stage3_lookup;
  assign second_state = group_state;
  assign second_candidate = stage_key_found ? stage3_candidate : chosen_candidate;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      found      <= '0;
      read_error <= '0;
      retried    <= '0;
    end else begin
      for (int lookup = 0; lookup < LOOKUPS; lookup++) begin
        if (join_write && (join_lookup == LOOKUP_W'(lookup))) begin
          found[lookup]       <= 1'b0;
          read_error[lookup]  <= 1'b0;
          retried[lookup]     <= 1'b0;
          state_asked[lookup] <= 1'b0;
          whole[lookup]       <= 1'b0;
        end else if (group_again && stage3_select[lookup]) begin
          read_error[lookup] <= 1'b0;
          retried[lookup]    <= 1'b1;
        end else if (stage3_valid && stage3_select[lookup]) begin
          if (stage_state_write || stage_key_found) begin
            found[lookup] <= 1'b1;
          end
          if (stage_state_write && !stage3_rsp.error) begin
            whole[lookup] <= 1'b1;
          end
          if (stage3_rsp.error) begin
            read_error[lookup] <= 1'b1;
          end
          if (group_state) begin
            state_asked[lookup] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lookup = 0; lookup < LOOKUPS; lookup++) begin
      if (stage3_valid && stage3_select[lookup] && (stage_state_write || stage_key_found)) begin
        found_candidate[lookup] <= stage3_candidate;
      end
      if (join_write && (join_lookup == LOOKUP_W'(lookup))) begin
        reads_done[lookup]  <= '0;
        reads_total[lookup] <= join_reads;
      end else if (second_valid && stage3_select[lookup]) begin
        reads_done[lookup] <= '0;
        if (group_state) begin
          reads_total[lookup] <= 3'd1;
        end
      end else if (stage3_valid && stage3_select[lookup] && stage3_rsp.last) begin
        reads_done[lookup] <= reads_done[lookup] + 3'd1;
      end
    end
  end

  // A read's key line always comes just ahead of its state line
  always_ff @(posedge clk) begin
    if (key_line3) begin
      key_pending[tag3] <= stage3_match;
    end
  end

  // ---------------------------------------------------------------------------
  // Delivery buffer
  // ---------------------------------------------------------------------------

  hd_key_line_t   buffer_key_line;
  hd_state_line_t buffer_state_line;

  hd_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(LOOKUPS)
  ) u_key_lines (
      .clk          (clk),
      .write_enable (stage_key_write),
      .write_address(stage3_lookup),
      .write_data   (stage3_rsp.data),
      .read_enable  (token_pop),
      .read_address (token_lookup),
      .read_data    (buffer_key_line)
  );

  hd_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(LOOKUPS)
  ) u_state_lines (
      .clk          (clk),
      .write_enable (stage_state_write),
      .write_address(stage3_lookup),
      .write_data   (stage3_rsp.data),
      .read_enable  (token_pop),
      .read_address (token_lookup),
      .read_data    (buffer_state_line)
  );

  // ---------------------------------------------------------------------------
  // Token queues
  // ---------------------------------------------------------------------------

  logic                           direct_valid;
  logic        [     TOKEN_W-1:0] direct_token;
  logic                           done_valid;
  logic        [    LOOKUP_W-1:0] done_lookup;
  logic                           take_done;
  logic                           prefer_done;
  logic                           queue_pop;
  logic        [    LOOKUP_W-1:0] queue_lookup;
  ftab_token_e                    queue_kind;
  logic                           side_room;
  logic        [SIDE_COUNT_W-1:0] reuse_count;
  logic        [SIDE_COUNT_W-1:0] drop_count;
  logic        [SIDE_COUNT_W-1:0] event_count;
  ftab_token_e                    token_kind;

  hd_fifo_ram #(
      .WIDTH(TOKEN_W),
      .DEPTH(LOOKUPS)
  ) u_direct (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (join_token_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  ({join_lookup, join_token}),
      .out_valid(direct_valid),
      .out_ready(queue_pop && !take_done),
      .out_data (direct_token),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  hd_fifo_ram #(
      .WIDTH(LOOKUP_W),
      .DEPTH(LOOKUPS)
  ) u_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (group_done && !second_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (stage3_lookup),
      .out_valid(done_valid),
      .out_ready(queue_pop && take_done),
      .out_data (done_lookup),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Four tokens can be past the room check, so each side queue keeps five free
  assign side_room = (reuse_count <= SIDE_COUNT_W'(SIDE_DEPTH - 5)) &&
      (drop_count <= SIDE_COUNT_W'(SIDE_DEPTH - 5)) &&
      (event_count <= SIDE_COUNT_W'(SIDE_DEPTH - 5));
  assign take_done = done_valid && (prefer_done || !direct_valid);
  assign queue_pop = (done_valid || direct_valid) && side_room;
  assign queue_lookup = take_done ? done_lookup : direct_token[TOKEN_W-1-:LOOKUP_W];
  assign queue_kind = take_done ? TOKEN_HBM : ftab_token_e'(direct_token[$bits(ftab_token_e)-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_done <= 1'b0;
    end else if (queue_pop) begin
      prefer_done <= !take_done;
    end
  end

  // The popped token is registered before it frees its lookup and reads the
  // per-lookup state, because the queue choice would otherwise drive every
  // one of those selects.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_pop <= 1'b0;
    end else begin
      token_pop <= queue_pop;
    end
  end

  // The per-lookup state is read through a decoded copy of the token,
  // because each token bit would otherwise select in every 128-way mux.
  always_ff @(posedge clk) begin
    token_lookup <= queue_lookup;
    token_select <= LOOKUPS'(1) << queue_lookup;
    token_kind   <= queue_kind;
  end

  assign free_valid  = token_pop;
  assign free_lookup = token_lookup;

  // The lookup's free bit is cleared from its own decoded register, because
  // the token register also drives the per-lookup state reads and would
  // otherwise fan out to every free bit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_mask <= '0;
    end else begin
      free_mask <= queue_pop ? LOOKUPS'(1) << queue_lookup : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Delivery stage 1: per-tag state
  // ---------------------------------------------------------------------------

  logic                         d1_valid;
  ftab_token_e                  d1_kind;
  logic                         d1_found;
  logic                         d1_error;
  logic                         d1_retried;
  logic                         d1_whole;
  logic        [CANDIDATE_W-1:0] d1_candidate;
  logic        [CANDIDATE_W-1:0] token_candidate;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d1_valid <= 1'b0;
    end else begin
      d1_valid <= token_pop;
    end
  end

  always_comb begin
    token_candidate = '0;
    for (int lookup = 0; lookup < LOOKUPS; lookup++) begin
      token_candidate |= found_candidate[lookup] & {CANDIDATE_W{token_select[lookup]}};
    end
  end

  always_ff @(posedge clk) begin
    if (token_pop) begin
      d1_kind      <= token_kind;
      d1_found     <= |(found & token_select);
      d1_error     <= |(read_error & token_select);
      d1_retried   <= |(retried & token_select);
      d1_whole     <= |(whole & token_select);
      d1_candidate <= token_candidate;
    end
  end

  // ---------------------------------------------------------------------------
  // Delivery stage 2: decision
  // ---------------------------------------------------------------------------

  ftab_half_entry_t              half_entry;
  logic                          half_hit;
  hd_key_line_t                  fresh_line;
  logic             [SLOT_W-1:0] found_slot;
  logic             [   BBU-1:0] found_bucket;
  logic                          completes;
  /* verilator lint_off UNUSEDSIGNAL */
  hd_dir_state_t                 sender;
  hd_dir_state_t                 responder;
  /* verilator lint_on UNUSEDSIGNAL */

  assign {half_hit, half_entry} = half_data;
  assign fresh_line = fresh_key_line(info_data);

  always_comb begin
    found_bucket = d1_candidate[1] ? info_data.bucket2[BBU-1:0] : info_data.bucket1[BBU-1:0];
    found_slot = '0;
    found_slot[BBU:0] = {found_bucket, d1_candidate[0]};
  end

  // The packet completes the handshake when it acknowledges the responder's
  // SYN and follows the initiator's
  assign sender = info_data.dir ? half_entry.state_line.dir1 : half_entry.state_line.dir0;
  assign responder = info_data.dir ? half_entry.state_line.dir0 : half_entry.state_line.dir1;
  assign completes = info_data.is_tcp && info_data.tcp_flags[TCP_ACK] &&
      !info_data.tcp_flags[TCP_SYN] && sender.flags.isn_valid && responder.flags.isn_valid &&
      ((info_data.seq - SEQ_W'(1)) == sender.isn) && ((info_data.ack - SEQ_W'(1)) == responder.isn);


  typedef enum logic [2:0] {
    PICK_FRESH,
    PICK_HALF,
    PICK_HBM,
    PICK_NONE,
    PICK_UNTRACKED
  } pick_e;

  logic                          d2_valid;
  pick_e                         d2_pick;
  hd_ctx_src_e                   d2_source;
  logic                          d2_slot_valid;
  logic             [SLOT_W-1:0] d2_slot;
  logic                          d2_reuse;
  logic                          d2_lost;
  logic                          d2_record_read;
  /* verilator lint_off UNUSEDSIGNAL */
  hd_ctx_req_t                   d2_info;
  hd_key_line_t                  d2_fresh_line;
  hd_key_line_t                  d2_key_line;
  hd_state_line_t                d2_state_line;
  ftab_half_entry_t              d2_half;
  /* verilator lint_on UNUSEDSIGNAL */
  pick_e                         pick;
  hd_ctx_src_e                   source;
  logic                          slot_valid;
  logic                          reuse;
  logic                          lost;

  always_comb begin
    pick       = PICK_FRESH;
    source     = CTX_FRESH;
    slot_valid = 1'b0;
    reuse      = 1'b0;
    lost       = 1'b0;
    case (d1_kind)
      TOKEN_HALF: begin
        pick   = PICK_HALF;
        source = CTX_FROM_HALF_OPEN;
      end
      TOKEN_NONE: begin
        pick   = PICK_NONE;
        source = CTX_REREAD_NONE;
      end
      TOKEN_HBM: begin
        if (d1_error || d1_retried) begin
          pick       = PICK_UNTRACKED;
          source     = CTX_UNTRACKED;
          slot_valid = d1_found;
        end else if (info_data.reread) begin
          pick       = d1_found ? PICK_HBM : PICK_NONE;
          source     = d1_found ? CTX_REREAD_FOUND : CTX_REREAD_NONE;
          slot_valid = d1_found;
        end else if (info_data.slot_valid) begin
          pick       = d1_found ? PICK_HBM : PICK_UNTRACKED;
          source     = d1_found ? CTX_FROM_HBM : CTX_UNTRACKED;
          slot_valid = d1_found;
        end else if (d1_found && half_hit && completes) begin
          pick       = PICK_HALF;
          source     = CTX_FROM_HALF_OPEN;
          slot_valid = 1'b1;
          reuse      = 1'b1;
        end else if (d1_found) begin
          pick       = PICK_HBM;
          source     = CTX_FROM_HBM;
          slot_valid = 1'b1;
          lost       = half_hit;
        end else if (half_hit) begin
          pick   = PICK_HALF;
          source = CTX_FROM_HALF_OPEN;
        end
      end
      default: begin
        pick   = PICK_FRESH;
        source = CTX_FRESH;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d2_valid <= 1'b0;
    end else begin
      d2_valid <= d1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (d1_valid) begin
      d2_pick       <= pick;
      d2_source     <= source;
      d2_slot_valid <= slot_valid;
      d2_slot       <= found_slot;
      d2_reuse      <= reuse;
      d2_lost       <= lost;
      d2_record_read <= slot_valid && d1_whole;
      d2_info       <= info_data;
      d2_fresh_line <= fresh_line;
      d2_key_line   <= buffer_key_line;
      d2_state_line <= buffer_state_line;
      d2_half       <= half_entry;
    end
  end

  // ---------------------------------------------------------------------------
  // Delivery stage 3: record, delivery and side effects
  // ---------------------------------------------------------------------------

  hd_record_t     record;
  hd_state_line_t fresh_state;
  hd_record_t     half_record;
  hd_event_t      reuse_event;
  hd_event_t      lost_event;
  hd_end_body_t   end_body;
  hd_alert_body_t alert_body;

  always_comb begin
    fresh_state       = '0;
    fresh_state.state = FLOW_NEW;
    if (!d2_info.is_tcp) begin
      fresh_state.dir1.isn = '1;
      fresh_state.dir0.isn = '1;
    end

    half_record = record_of_half(d2_half);

    case (d2_pick)
      PICK_HALF: begin
        record = half_record;
      end
      PICK_HBM: begin
        record.key_line   = d2_key_line;
        record.state_line = d2_state_line;
      end
      // A record read whole is kept, so the lane releases its holder and
      // retained spans before the record is deleted
      PICK_UNTRACKED: begin
        record.key_line = d2_record_read ? d2_key_line : d2_fresh_line;
        record.state_line = d2_record_read ? d2_state_line : fresh_state;
        record.state_line.state = FLOW_UNTRACKED;
        record.state_line.flags.untracked = 1'b1;
      end
      default: begin
        record.key_line   = d2_fresh_line;
        record.state_line = fresh_state;
      end
    endcase
  end

  // Flow end of the old record on reuse
  always_comb begin
    end_body                = '0;
    end_body.key            = d2_key_line.key;
    end_body.first_time     = d2_key_line.created;
    end_body.last_time      = line_time(d2_state_line.last_time, d2_info.timestamp);
    end_body.dir1.packets   = d2_state_line.dir1.packets;
    end_body.dir1.bytes     = 64'(dir_bytes(d2_state_line.dir1));
    end_body.dir1.tcp_flags = d2_state_line.dir1.tcp_flags;
    end_body.dir0.packets   = d2_state_line.dir0.packets;
    end_body.dir0.bytes     = 64'(dir_bytes(d2_state_line.dir0));
    end_body.dir0.tcp_flags = d2_state_line.dir0.tcp_flags;

    reuse_event             = '0;
    reuse_event.hdr.kind    = EVENT_FLOW_END;
    reuse_event.hdr.reason  = END_REUSE;
    reuse_event.hdr.count   = 32'd1;
    reuse_event.hdr.slot    = 32'(d2_slot);
    reuse_event.hdr.flow_id = d2_key_line.flow_id;
    reuse_event.hdr.time_ns = d2_info.timestamp;
    reuse_event.body        = end_body;

    alert_body              = '0;
    alert_body.key          = d2_info.key;
    alert_body.dir          = 8'(d2_info.dir);
    alert_body.seq          = d2_info.seq;

    lost_event              = '0;
    lost_event.hdr.kind     = EVENT_ALERT;
    lost_event.hdr.reason   = ALERT_HALF_OPEN_LOST;
    lost_event.hdr.count    = 32'd1;
    lost_event.hdr.slot     = 32'(d2_slot);
    lost_event.hdr.flow_id  = d2_info.flow_id;
    lost_event.hdr.time_ns  = d2_info.timestamp;
    lost_event.body         = alert_body;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dlv_valid          <= 1'b0;
      stat_half_open_hit <= 1'b0;
      stat_untracked     <= 1'b0;
    end else begin
      dlv_valid          <= d2_valid;
      stat_half_open_hit <= d2_valid && (d2_source == CTX_FROM_HALF_OPEN);
      stat_untracked     <= d2_valid && (d2_source == CTX_UNTRACKED);
    end
  end

  always_ff @(posedge clk) begin
    if (d2_valid) begin
      dlv.engine     <= d2_info.engine;
      dlv.cell_index <= d2_info.cell_index;
      dlv.source     <= d2_source;
      dlv.slot_valid <= d2_slot_valid;
      dlv.slot       <= d2_slot_valid ? d2_slot : '0;
      dlv.record     <= record;
    end
  end

  // Side queues
  hd_mem_req_t  reuse_in;
  hd_key_line_t reuse_line;

  always_comb begin
    reuse_line               = d2_key_line;
    reuse_line.created       = d2_half.key_line.created;
    reuse_in.write           = 1'b1;
    reuse_in.line            = table_line_base + HBM_LINE_ADDR_W'({d2_slot, 1'b0});
    reuse_in.lines_minus_one = 2'd0;
    reuse_in.tag             = {TAG_GROUP_REUSE, (TAG_W - 2)'(0)};
    reuse_in.group_last      = 1'b1;
    reuse_in.strobe          = CREATED_STROBE;
    reuse_in.data            = reuse_line;
  end

  hd_fifo #(
      .WIDTH($bits(hd_mem_req_t)),
      .DEPTH(SIDE_DEPTH)
  ) u_reuse (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (d2_valid && d2_reuse),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (reuse_in),
      .out_valid(reuse_valid),
      .out_ready(reuse_ready),
      .out_data (reuse_req),
      .count    (reuse_count)
  );

  hd_fifo #(
      .WIDTH($bits(hd_key_t) + FLOW_ID_W),
      .DEPTH(SIDE_DEPTH)
  ) u_drop (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (d2_valid && (d2_reuse || d2_lost)),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  ({d2_info.key, d2_info.flow_id}),
      .out_valid(drop_valid),
      .out_ready(drop_ready),
      .out_data ({drop_key, drop_flow_id}),
      .count    (drop_count)
  );

  hd_fifo_ram #(
      .WIDTH(EVENT_W),
      .DEPTH(SIDE_DEPTH)
  ) u_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (d2_valid && (d2_reuse || d2_lost)),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (d2_reuse ? reuse_event : lost_event),
      .out_valid(event_valid),
      .out_ready(event_ready),
      .out_data (event_rec),
      .count    (event_count)
  );

endmodule
