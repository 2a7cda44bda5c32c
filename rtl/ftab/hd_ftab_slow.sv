// =============================================================================
// hd_ftab_slow.sv: relocating insert, one chain of moves
// =============================================================================

// One insert that the head found without a free slot runs here beside the
// write-back pipeline. The insert's buckets are locked at the start, and each
// alternate bucket is claimed before its fingerprints are read. No work begins
// on a locked bucket until the work stage and the own-key entries have left
// it. The chain is moved from its far end, one move per write response, and
// the insert is written last.
//
// The mover's index is a port, tied by the movers, so one netlist serves
// every mover.
module hd_ftab_slow #(
    parameter  int HALF_SET_BITS = 13,
    localparam int LOCKS         = hd_ftab_pkg::MOVER_LOCKS,
    localparam int ALL_LOCKS     = hd_ftab_pkg::MOVER_LOCKS * hd_ftab_pkg::MOVERS,
    localparam int BBU           = hd_pkg::BUCKET_BITS
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                  [   hd_ftab_pkg::MOVER_W-1:0]          mover,
    input  logic                  [hd_pkg::HBM_LINE_ADDR_W-1:0]          table_line_base,
    output logic                                                         idle,
    // inserts
    input  logic                                                         start,
    input  hd_pkg::hd_ftab_wb_t                                          start_op,
    output logic                                                         done,
    input  logic                                                         done_take,
    output hd_pkg::hd_ftab_wb_t                                          done_op,
    output logic                                                         done_slot_valid,
    output logic                                                         done_full,
    output logic                  [         hd_pkg::SLOT_W-1:0]          done_slot,
    // fingerprints
    output logic                                                         fp_read_valid,
    input  logic                                                         fp_read_ready,
    output logic                  [                    BBU-1:0]          fp_read_bucket_a,
    output logic                  [                    BBU-1:0]          fp_read_bucket_b,
    input  logic                                                         fp_result_valid,
    input  logic                  [                        7:0]          fp_result_a,
    input  logic                  [                        7:0]          fp_result_b,
    output logic                                                         fp_write_valid,
    output logic                  [                      BBU:0]          fp_write_slot,
    output logic                  [           hd_pkg::FP_W-1:0]          fp_write_fp,
    // table port
    output logic                                                         mem_req_valid,
    input  logic                                                         mem_req_ready,
    output hd_pkg::hd_mem_req_t                                          mem_req,
    input  logic                                                         mem_rsp_valid,
    // Responses arrive routed by their tag, which is not read again here
    /* verilator lint_off UNUSEDSIGNAL */
    input  hd_pkg::hd_mem_rsp_t                                          mem_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    // half-open table
    output logic                                                         half_valid,
    input  logic                                                         half_ready,
    output logic                  [          HALF_SET_BITS-1:0]          half_set,
    output hd_pkg::hd_key_t                                              half_key,
    // locks: this mover's, every mover's, the claim turn and the pipeline's
    // use of this mover's buckets
    output logic                  [                  LOCKS-1:0]          lock_valid,
    output logic                  [                  LOCKS-1:0][BBU-1:0] lock_bucket,
    input  logic                  [              ALL_LOCKS-1:0]          all_lock_valid,
    input  logic                  [              ALL_LOCKS-1:0][BBU-1:0] all_lock_bucket,
    output logic                                                         claiming,
    input  logic                                                         claim_grant,
    input  logic                  [    hd_ftab_pkg::MOVERS-1:0]          older,
    output logic                  [                    BBU-1:0]          work_bucket_a,
    output logic                  [                    BBU-1:0]          work_bucket_b,
    input  logic                                                         buckets_busy,
    // victim records, in the store that the movers share
    output logic                                                         record_write,
    output logic                  [                        2:0]          record_write_address,
    output logic                                                         record_read_request,
    output logic                  [                        2:0]          record_read_address,
    input  logic                                                         record_read_grant,
    input  logic                  [         hd_pkg::LINE_W-1:0]          record_read_data,
    // lookups in flight and residency, shared by the movers in turn
    output logic                                                         query_want,
    input  logic                                                         query_grant,
    output logic                  [                    BBU-1:0]          query_bucket,
    input  logic                                                         query_busy,
    output logic                  [         hd_pkg::SLOT_W-1:0]          resid_slot,
    input  logic                                                         resid_busy,
    // slot notices
    output logic                                                         note_valid,
    output hd_pkg::hd_slot_note_t                                        note,
    input  logic                                                         port_busy,
    // table full
    output logic                                                         event_valid,
    input  logic                                                         event_ready,
    output hd_pkg::hd_event_t                                            event_rec,
    // statistics
    output logic                                                         stat_table_full
);
  import hd_pkg::*;
  import hd_ftab_pkg::*;

  localparam int QUERY_WAIT = 5;
  localparam int HOLD_LIMIT = 511;
  localparam int TAG_LOW_W = TAG_W - MOVER_W - 2;

  // Reads and move writes come back under the mover's own group and index,
  // one read at a time. The insert's own writes go under the write-back
  // group, whose write responses no one waits for.
  localparam logic [TAG_W-1:0] TAG_WRITE = {TAG_GROUP_WBACK, (TAG_W - 2)'(0)};
  localparam logic [BBU-1:0] NO_BUCKET = '0;

  logic [TAG_W-1:0] tag_self;

  assign tag_self = TAG_W'({TAG_GROUP_MOVER, mover}) << TAG_LOW_W;

  if (TAG_LOW_W < 0) begin : g_bad_tags
    $error("hd_ftab_slow: MOVER_W does not fit the memory tag");
  end

  typedef enum logic [4:0] {
    S_IDLE,
    S_START_WAIT,
    S_HALF,
    S_FP_READ,
    S_FP_WAIT,
    S_OWN_READ,
    S_OWN_WAIT,
    S_DECIDE,
    S_WRITE_STATE,
    S_WRITE_KEY,
    S_REL_DRAIN,
    S_REL_RESID,
    S_REL_READ,
    S_REL_READ_WAIT,
    S_REL_CHECK,
    S_REL_HELD,
    S_REL_LOCK_WAIT,
    S_REL_FP_READ,
    S_REL_FP_WAIT,
    S_MOVE_LOAD_STATE,
    S_MOVE_FETCH_STATE,
    S_MOVE_STATE,
    S_MOVE_LOAD_KEY,
    S_MOVE_FETCH_KEY,
    S_MOVE_KEY,
    S_MOVE_WAIT,
    S_FULL,
    S_RSP
  } state_e;

  state_e                   state;
  // Only the hashes and the record of the insert are used
  /* verilator lint_off UNUSEDSIGNAL */
  hd_ftab_wb_t              op;
  /* verilator lint_on UNUSEDSIGNAL */
  hd_key_line_t             op_key_line;
  logic           [BBU-1:0] op_bucket1;
  logic           [BBU-1:0] op_bucket2;
  hd_key_hashes_t           op_hashes;
  logic                     accept;

  assign op_bucket1 = op.bucket1[BBU-1:0];
  assign op_bucket2 = op.bucket2[BBU-1:0];

  always_comb begin
    op_hashes                         = '0;
    op_hashes.fp                      = op.fp;
    op_hashes.bucket1                 = BUCKET_BITS'(op_bucket1);
    op_hashes.bucket2                 = BUCKET_BITS'(op_bucket2);
    op_key_line                       = op.record.key_line;
    op_key_line.flags[KEY_LINE_VALID] = 1'b1;
    op_key_line.hashes                = op_hashes;
  end

  assign accept = start && (state == S_IDLE);
  assign idle = (state == S_IDLE) && !mem_req_valid;
  assign claiming = state == S_REL_CHECK;
  assign query_want = (state == S_REL_DRAIN) || (state == S_REL_RESID);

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

  // ---------------------------------------------------------------------------
  // Registers of the operation
  // ---------------------------------------------------------------------------

  logic [CANDIDATES-1:0]                own_mask;
  logic [CANDIDATES-1:0]                free_mask;
  logic [           2:0]                own_waiting;
  logic                                 own_found;
  logic                                 own_error;
  logic [    SLOT_W-1:0]                own_slot;
  logic [    SLOT_W-1:0]                target;
  logic                                 full;
  logic                                 own_pick;
  logic [           1:0]                own_pick_mask;
  logic                                 own_read_bucket;
  logic                                 own_read_first;
  logic                                 own_read_both;
  logic                                 own_issue;
  logic [CANDIDATES-1:0][   SLOT_W-1:0] candidate_slot;

  // Relocation
  logic [           2:0]                depth;
  logic [CANDIDATES-1:0][   SLOT_W-1:0] path_slot;
  logic [CANDIDATES-1:0][     FP_W-1:0] path_fp;
  logic [CANDIDATES-1:0][FLOW_ID_W-1:0] path_flow_id;
  logic [    SLOT_W-1:0]                free_slot;
  logic [CANDIDATES-1:0][   SLOT_W-1:0] try_slot;
  logic [           2:0]                try_count;
  logic [           2:0]                try_index;
  logic [           2:0]                try_start;
  logic [    SLOT_W-1:0]                victim;
  logic [           2:0]                wait_count;
  logic [           8:0]                hold_count;
  logic [           1:0]                line_count;
  logic [           2:0]                move;
  logic [       BBU-1:0]                alternate;
  logic                                 move_error;
  logic [          15:0]                lfsr;
  logic                                 unlock;

  assign candidate_slot[0] = slot_of(op_bucket1, 1'b0);
  assign candidate_slot[1] = slot_of(op_bucket1, 1'b1);
  assign candidate_slot[2] = slot_of(op_bucket2, 1'b0);
  assign candidate_slot[3] = slot_of(op_bucket2, 1'b1);

  // Line of the move on the table port, fetched from the shared store
  logic           [LINE_W-1:0] move_data;

  // Responses of this unit's reads and of the move writes
  logic                        read_rsp;
  logic                        move_rsp;
  hd_key_line_t                rsp_key_line;
  // Of the victim's lines only validity, holder and hashes are checked
  /* verilator lint_off UNUSEDSIGNAL */
  hd_state_line_t              rsp_state_line;

  assign read_rsp = mem_rsp_valid && !mem_rsp.write;
  assign move_rsp = mem_rsp_valid && mem_rsp.write;
  assign rsp_key_line = mem_rsp.data;
  assign rsp_state_line = mem_rsp.data;
  assign record_write = read_rsp && (state == S_REL_READ_WAIT);
  assign record_write_address = {depth[1:0], mem_rsp.index[0]};

  // Victim checks, on the registered key and state lines
  hd_key_line_t             victim_key_line;
  logic                     victim_holding;
  logic                     victim_valid;
  hd_key_hashes_t           victim_hashes;
  logic                     victim_in_path;
  logic           [BBU-1:0] victim_bucket;
  /* verilator lint_on UNUSEDSIGNAL */

  assign victim_hashes = victim_key_line.hashes;
  assign victim_bucket = bucket_of(victim);

  always_comb begin
    victim_in_path = 1'b0;
    for (int step = 0; step < CANDIDATES; step++) begin
      if ((3'(step) < depth) && (path_slot[step] == victim)) begin
        victim_in_path = 1'b1;
      end
    end
  end

  // The victim's other bucket must not be in another mover's chain
  logic [BBU-1:0] victim_alternate;
  logic           alternate_older;
  logic           alternate_younger;
  logic           alternate_foreign;
  logic           victim_placeable;
  logic           victim_movable;
  logic           hold_expired;

  assign victim_alternate = (victim_hashes.bucket1[BBU-1:0] == victim_bucket) ?
      victim_hashes.bucket2[BBU-1:0] : victim_hashes.bucket1[BBU-1:0];

  always_comb begin
    alternate_older   = 1'b0;
    alternate_younger = 1'b0;
    for (int lock = 0; lock < ALL_LOCKS; lock++) begin
      if ((MOVER_W'(lock / LOCKS) != mover) && all_lock_valid[lock] &&
          (all_lock_bucket[lock] == victim_alternate)) begin
        if (older[lock/LOCKS]) begin
          alternate_older = 1'b1;
        end else begin
          alternate_younger = 1'b1;
        end
      end
    end
  end

  assign alternate_foreign = alternate_older || alternate_younger;
  assign hold_expired = hold_count == 9'(HOLD_LIMIT);

  assign victim_placeable = victim_valid && !victim_holding && !victim_in_path &&
      (victim_hashes.bucket1[BBU-1:0] != victim_hashes.bucket2[BBU-1:0]) &&
      ((victim_hashes.bucket1[BBU-1:0] == victim_bucket) ||
       (victim_hashes.bucket2[BBU-1:0] == victim_bucket));
  assign victim_movable = victim_placeable && !alternate_foreign;

  // Free slot of the alternate bucket
  logic [1:0] alternate_free;
  assign alternate_free = {fp_result_a[7:4] == '0, fp_result_a[3:0] == '0};

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  logic key_fire;
  logic mem_fire;

  assign mem_fire = mem_req_valid && mem_req_ready;
  assign key_fire = mem_fire && (state == S_WRITE_KEY || state == S_MOVE_KEY);

  function automatic logic [CANDIDATES-1:0] lowest(logic [CANDIDATES-1:0] mask);
    return mask & (~mask + CANDIDATES'(1));
  endfunction


  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= S_IDLE;
      mem_req_valid <= 1'b0;
      fp_read_valid <= 1'b0;
      half_valid    <= 1'b0;
      event_valid   <= 1'b0;
      lock_valid    <= '0;
      unlock        <= 1'b0;
      lfsr          <= 16'hACE1 ^ (16'(mover) * 16'h1357);
    end else begin
      if (mem_fire) begin
        mem_req_valid <= 1'b0;
      end
      if (fp_read_valid && fp_read_ready) begin
        fp_read_valid <= 1'b0;
      end
      if (half_valid && half_ready) begin
        half_valid <= 1'b0;
      end
      if (event_valid && event_ready) begin
        event_valid <= 1'b0;
      end
      // The locks go only once the port has taken the insert's key line, so
      // its fingerprint write is in the history before the head sees the
      // buckets free
      if (unlock && !port_busy) begin
        lock_valid <= '0;
        unlock     <= 1'b0;
      end

      case (state)
        S_IDLE: begin
          if (accept) begin
            full           <= 1'b0;
            lock_valid     <= LOCKS'(2'b11);
            lock_bucket[0] <= start_op.bucket1[BBU-1:0];
            lock_bucket[1] <= start_op.bucket2[BBU-1:0];
            state          <= S_START_WAIT;
          end
        end

        // Operations that the pipeline decided before the lock leave the
        // buckets first. The lock is a cycle old when the check is made.
        S_START_WAIT: begin
          if (!buckets_busy) begin
            fp_read_valid <= 1'b1;
            state         <= S_FP_READ;
          end
        end

        // Removal of the half-open entry after an insert
        S_HALF: begin
          if (half_valid && half_ready) begin
            state <= S_RSP;
          end
        end

        // Insert: fingerprints of both buckets
        S_FP_READ: begin
          if (fp_read_valid && fp_read_ready) begin
            state <= S_FP_WAIT;
          end
        end
        S_FP_WAIT: begin
          if (fp_result_valid) begin
            own_mask[0]  <= fp_result_a[3:0] == op.fp;
            own_mask[1]  <= fp_result_a[7:4] == op.fp;
            own_mask[2]  <= (fp_result_b[3:0] == op.fp) && (op_bucket1 != op_bucket2);
            own_mask[3]  <= (fp_result_b[7:4] == op.fp) && (op_bucket1 != op_bucket2);
            free_mask[0] <= fp_result_a[3:0] == '0;
            free_mask[1] <= fp_result_a[7:4] == '0;
            free_mask[2] <= (fp_result_b[3:0] == '0) && (op_bucket1 != op_bucket2);
            free_mask[3] <= (fp_result_b[7:4] == '0) && (op_bucket1 != op_bucket2);
            state        <= S_OWN_READ;
          end
        end

        // Key lines of candidates with the insert's own fingerprint
        S_OWN_READ: begin
          if (own_issue) begin
            mem_req_valid <= 1'b1;
            own_mask      <= own_pick ? {2'b00, own_mask[1:0]} : {own_mask[3:2], 2'b00};
          end else if ((own_mask == '0) && (!mem_req_valid || mem_fire)) begin
            state <= S_OWN_WAIT;
          end
        end
        S_OWN_WAIT: begin
          if (own_waiting == '0) begin
            state <= S_DECIDE;
          end
        end

        // A failed key-line read may hide the insert's own record, so the
        // insert ends as if the table were full rather than place a second copy
        S_DECIDE: begin
          if (own_found) begin
            target <= own_slot;
            state <= S_WRITE_STATE;
            mem_req_valid <= 1'b1;
          end else if (own_error) begin
            state <= S_FULL;
          end else if (free_mask != '0) begin
            target <= candidate_slot[index_of(lowest(free_mask))];
            state <= S_WRITE_STATE;
            mem_req_valid <= 1'b1;
          end else begin
            depth      <= '0;
            try_slot   <= candidate_slot;
            try_count  <= 3'd4;
            try_start  <= {1'b0, lfsr[1:0]};
            try_index  <= '0;
            lfsr       <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
            state      <= S_REL_DRAIN;
            wait_count <= '0;
          end
        end

        // Record of the insert: state line, then key line
        S_WRITE_STATE: begin
          if (mem_fire) begin
            mem_req_valid <= 1'b1;
            state         <= S_WRITE_KEY;
          end
        end
        S_WRITE_KEY: begin
          if (mem_fire) begin
            unlock     <= 1'b1;
            half_valid <= 1'b1;
            state      <= S_HALF;
          end
        end

        // Relocation: wait for lookups already reading the victim's bucket
        S_REL_DRAIN: begin
          hold_count <= '0;
          wait_count <= query_grant ? wait_count + 3'd1 : '0;
          if (query_grant && (wait_count == 3'(QUERY_WAIT))) begin
            wait_count <= '0;
            if (!query_busy) begin
              state <= S_REL_RESID;
            end
          end
        end
        S_REL_RESID: begin
          wait_count <= wait_count + 3'd1;
          if (wait_count == 3'(QUERY_WAIT)) begin
            wait_count <= '0;
            if (resid_busy) begin
              state <= S_REL_CHECK;
              victim_valid <= 1'b0;
            end else begin
              mem_req_valid <= 1'b1;
              state         <= S_REL_READ;
            end
          end
        end
        S_REL_READ: begin
          if (mem_fire) begin
            state <= S_REL_READ_WAIT;
          end
        end
        S_REL_READ_WAIT: begin
          if (read_rsp) begin
            if (mem_rsp.index == 2'd0) begin
              victim_key_line <= rsp_key_line;
              victim_valid    <= rsp_key_line.flags[KEY_LINE_VALID] && !mem_rsp.error;
            end else begin
              victim_holding <= rsp_state_line.holder_valid || mem_rsp.error;
            end
            if (mem_rsp.last) begin
              state <= S_REL_CHECK;
            end
          end
        end
        // The claim of the alternate bucket is taken by one mover at a time
        S_REL_CHECK: begin
          if (!claim_grant) begin
            state <= S_REL_CHECK;
          end else if (victim_movable) begin
            path_slot[depth[1:0]]     <= victim;
            path_fp[depth[1:0]]       <= victim_hashes.fp;
            path_flow_id[depth[1:0]]  <= victim_key_line.flow_id;
            alternate                 <= victim_alternate;
            lock_valid[2+depth[1:0]]  <= 1'b1;
            lock_bucket[2+depth[1:0]] <= victim_alternate;
            state                     <= S_REL_LOCK_WAIT;
          end else if (victim_placeable && (alternate_older || !hold_expired)) begin
            state <= S_REL_HELD;
          end else if ((try_index + 3'd1) < try_count) begin
            try_index  <= try_index + 3'd1;
            wait_count <= '0;
            state      <= S_REL_DRAIN;
          end else begin
            state <= S_FULL;
          end
        end
        // The other bucket is in another chain. An older chain is waited out,
        // and a younger one for HOLD_LIMIT cycles at most, so every unbounded
        // wait points to an older mover and no cycle of waits can form.
        S_REL_HELD: begin
          if (!hold_expired) begin
            hold_count <= hold_count + 9'd1;
          end
          if (!alternate_foreign || (!alternate_older && hold_expired)) begin
            state <= S_REL_CHECK;
          end
        end
        S_REL_LOCK_WAIT: begin
          if (!buckets_busy) begin
            fp_read_valid <= 1'b1;
            state         <= S_REL_FP_READ;
          end
        end
        S_REL_FP_READ: begin
          if (fp_read_valid && fp_read_ready) begin
            state <= S_REL_FP_WAIT;
          end
        end
        S_REL_FP_WAIT: begin
          if (fp_result_valid) begin
            if (alternate_free != '0) begin
              free_slot <= slot_of(alternate, !alternate_free[0]);
              depth     <= depth + 3'd1;
              move      <= depth;
              state     <= S_MOVE_LOAD_STATE;
            end else if (depth != 3'(CANDIDATES - 1)) begin
              depth       <= depth + 3'd1;
              try_slot[0] <= slot_of(alternate, 1'b0);
              try_slot[1] <= slot_of(alternate, 1'b1);
              try_count   <= 3'd2;
              try_start   <= {2'b00, lfsr[0]};
              try_index   <= '0;
              lfsr        <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
              wait_count  <= '0;
              state       <= S_REL_DRAIN;
            end else begin
              state <= S_FULL;
            end
          end
        end

        // Moves from the far end: state line, key line, both responses. Each
        // line is read from the shared store into move_data first.
        S_MOVE_LOAD_STATE: begin
          line_count <= '0;
          move_error <= 1'b0;
          if (record_read_grant) begin
            state <= S_MOVE_FETCH_STATE;
          end
        end
        S_MOVE_FETCH_STATE: begin
          move_data     <= record_read_data;
          mem_req_valid <= 1'b1;
          state         <= S_MOVE_STATE;
        end
        S_MOVE_STATE: begin
          line_count <= line_count + 2'(move_rsp);
          move_error <= move_error || (move_rsp && mem_rsp.error);
          if (mem_fire) begin
            state <= S_MOVE_LOAD_KEY;
          end
        end
        S_MOVE_LOAD_KEY: begin
          line_count <= line_count + 2'(move_rsp);
          move_error <= move_error || (move_rsp && mem_rsp.error);
          if (record_read_grant) begin
            state <= S_MOVE_FETCH_KEY;
          end
        end
        S_MOVE_FETCH_KEY: begin
          line_count    <= line_count + 2'(move_rsp);
          move_error    <= move_error || (move_rsp && mem_rsp.error);
          move_data     <= record_read_data;
          mem_req_valid <= 1'b1;
          state         <= S_MOVE_KEY;
        end
        S_MOVE_KEY: begin
          line_count <= line_count + 2'(move_rsp);
          move_error <= move_error || (move_rsp && mem_rsp.error);
          if (mem_fire) begin
            state <= S_MOVE_WAIT;
          end
        end
        S_MOVE_WAIT: begin
          line_count <= line_count + 2'(move_rsp);
          move_error <= move_error || (move_rsp && mem_rsp.error);
          if ((line_count + 2'(move_rsp)) == 2'd2) begin
            if (move_error || (move_rsp && mem_rsp.error)) begin
              state <= S_FULL;
            end else if (move == '0) begin
              target        <= path_slot[0];
              mem_req_valid <= 1'b1;
              state         <= S_WRITE_STATE;
            end else begin
              move  <= move - 3'd1;
              state <= S_MOVE_LOAD_STATE;
            end
          end
        end

        // No place: event, then the refusal
        S_FULL: begin
          lock_valid <= '0;
          if (!event_valid) begin
            event_valid <= 1'b1;
            full        <= 1'b1;
          end else if (event_ready) begin
            state <= S_RSP;
          end
        end

        S_RSP: begin
          if (done_take) begin
            state <= S_IDLE;
          end
        end

        default: begin
          state <= S_IDLE;
        end
      endcase
    end
  end

  // Own-key reads, one bucket at a time, and compare on the key lines that
  // come back. A read of both slots of a bucket spans three lines (key,
  // state and key).
  assign own_issue = (state == S_OWN_READ) && !mem_req_valid && (own_waiting == '0) &&
      (own_mask != '0);
  assign own_pick = own_mask[1:0] == '0;
  assign own_pick_mask = own_pick ? own_mask[3:2] : own_mask[1:0];

  always_ff @(posedge clk) begin
    if (own_issue) begin
      own_read_bucket <= own_pick;
      own_read_first  <= !own_pick_mask[0];
      own_read_both   <= own_pick_mask == 2'b11;
    end
    if (state == S_FP_WAIT) begin
      own_waiting <= '0;
    end else begin
      own_waiting <= own_waiting + 3'(own_issue) - 3'(read_rsp && mem_rsp.last);
    end
    if (state == S_FP_WAIT) begin
      own_error <= 1'b0;
    end else if ((state == S_OWN_READ || state == S_OWN_WAIT) && read_rsp && mem_rsp.error) begin
      own_error <= 1'b1;
    end
    if (state == S_FP_WAIT) begin
      own_found <= 1'b0;
    end else if ((state == S_OWN_READ || state == S_OWN_WAIT) && read_rsp && !mem_rsp.error &&
        !mem_rsp.index[0] && rsp_key_line.flags[KEY_LINE_VALID] &&
        (rsp_key_line.key == op.record.key_line.key)) begin
      own_found <= 1'b1;
      own_slot  <= candidate_slot[{own_read_bucket, own_read_first|mem_rsp.index[1]}];
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      op <= start_op;
    end
  end

  // Victim of the current try
  logic [1:0] try_pick;
  assign try_pick = 2'(try_start + try_index) & ((try_count == 3'd4) ? 2'd3 : 2'd1);

  always_ff @(posedge clk) begin
    victim <= try_slot[try_pick];
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  logic [SLOT_W-1:0] move_target;
  assign move_target = (move == (depth - 3'd1)) ? free_slot : path_slot[move[1:0]+2'd1];

  assign record_read_request = (state == S_MOVE_LOAD_STATE) || (state == S_MOVE_LOAD_KEY);
  assign record_read_address = {move[1:0], state == S_MOVE_LOAD_STATE};

  always_comb begin
    mem_req            = '0;
    mem_req.group_last = 1'b1;
    mem_req.tag        = TAG_WRITE;
    case (state)
      S_OWN_READ, S_OWN_WAIT: begin
        mem_req.line = table_line_base +
            HBM_LINE_ADDR_W'({candidate_slot[{own_read_bucket, own_read_first}], 1'b0});
        mem_req.lines_minus_one = own_read_both ? 2'd2 : 2'd0;
        mem_req.tag = tag_self;
      end
      S_WRITE_STATE: begin
        mem_req.write  = 1'b1;
        mem_req.line   = table_line_base + HBM_LINE_ADDR_W'({target, 1'b1});
        mem_req.strobe = '1;
        mem_req.data   = op.record.state_line;
      end
      S_WRITE_KEY: begin
        mem_req.write  = 1'b1;
        mem_req.line   = table_line_base + HBM_LINE_ADDR_W'({target, 1'b0});
        mem_req.strobe = KEY_LINE_STROBE;
        mem_req.data   = op_key_line;
      end
      S_REL_READ, S_REL_READ_WAIT: begin
        mem_req.line            = table_line_base + HBM_LINE_ADDR_W'({victim, 1'b0});
        mem_req.lines_minus_one = 2'd1;
        mem_req.tag             = tag_self;
      end
      S_MOVE_STATE: begin
        mem_req.write  = 1'b1;
        mem_req.line   = table_line_base + HBM_LINE_ADDR_W'({move_target, 1'b1});
        mem_req.strobe = '1;
        mem_req.data   = move_data;
        mem_req.tag    = tag_self;
      end
      S_MOVE_KEY, S_MOVE_WAIT: begin
        mem_req.write  = 1'b1;
        mem_req.line   = table_line_base + HBM_LINE_ADDR_W'({move_target, 1'b0});
        mem_req.strobe = KEY_LINE_STROBE;
        mem_req.data   = move_data;
        mem_req.tag    = tag_self;
      end
      default: begin
        mem_req.write = 1'b0;
      end
    endcase
  end

  // Fingerprints: both buckets of the insert, or the alternate bucket
  assign fp_read_bucket_a = (state == S_REL_FP_READ) ? alternate : op_bucket1;
  assign fp_read_bucket_b = (state == S_REL_FP_READ) ? alternate : op_bucket2;

  // A fingerprint changes with its key line
  always_comb begin
    fp_write_valid = key_fire;
    fp_write_slot  = '0;
    fp_write_fp    = '0;
    if (state == S_WRITE_KEY) begin
      fp_write_slot = target[BBU:0];
      fp_write_fp   = op.fp;
    end else if (state == S_MOVE_KEY) begin
      fp_write_slot = move_target[BBU:0];
      fp_write_fp   = path_fp[move[1:0]];
    end
  end

  // Slot notices: the insert, and each move with its old slot
  always_comb begin
    note_valid    = key_fire;
    note          = '0;
    note.kind     = NOTE_INSERT;
    note.flow_id  = op.record.key_line.flow_id;
    note.slot     = target;
    note.old_slot = '0;
    note.state    = op.record.state_line.state;
    if (state == S_MOVE_KEY) begin
      note.kind     = NOTE_MOVE;
      note.flow_id  = path_flow_id[move[1:0]];
      note.slot     = move_target;
      note.old_slot = path_slot[move[1:0]];
    end
  end

  // Removal of the flow's half-open entry
  assign half_set        = op.record.key_line.flow_id[HALF_SET_BITS-1:0];
  assign half_key        = op.record.key_line.key;

  assign query_bucket    = (state == S_REL_DRAIN) ? bucket_of(victim) : NO_BUCKET;
  assign work_bucket_a   = (state == S_REL_LOCK_WAIT) ? alternate : op_bucket1;
  assign work_bucket_b   = (state == S_REL_LOCK_WAIT) ? alternate : op_bucket2;
  assign resid_slot      = victim;

  // ---------------------------------------------------------------------------
  // Result and event
  // ---------------------------------------------------------------------------

  assign done            = (state == S_RSP) && !unlock;
  assign done_op         = op;
  assign done_slot_valid = !full;
  assign done_full       = full;
  assign done_slot       = full ? '0 : target;
  assign stat_table_full = done && done_take && full;

  always_comb begin
    event_rec             = '0;
    event_rec.hdr.kind    = EVENT_TABLE_FULL;
    event_rec.hdr.count   = '0;
    event_rec.hdr.flow_id = op.record.key_line.flow_id;
    event_rec.hdr.time_ns = TIME_W'({op.record.state_line.last_time, LAST_TIME_SHIFT'(0)});
  end

endmodule
