// =============================================================================
// hd_ftab_own.sv: key-line reads of own-fingerprint inserts
// =============================================================================

// An insert whose candidates hold its own fingerprint waits here while the key
// lines of those candidates are read, so the write-back pipeline goes on
// behind it. Each entry holds the free slot it reserved at the head, and
// leaves with its own record's slot if a key line holds its key, or with the
// reserved slot otherwise. An entry whose read failed without finding its key
// leaves for a mover instead, because its record may be in the slot it could
// not read. It holds neither its slot nor its buckets while it waits for the
// mover, because a mover that locked one of those buckets waits for every
// entry that holds it. One read per bucket covers its matching slots, and the
// tag names the entry and the bucket.
module hd_ftab_own #(
    parameter  int ENTRIES = 8,
    localparam int INDEX_W = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,
    input logic [hd_pkg::HBM_LINE_ADDR_W-1:0] table_line_base,
    output logic empty,
    // entry from the head of the queue
    output logic load_ready,
    input logic load,
    input hd_pkg::hd_ftab_wb_t load_op,
    input logic [hd_ftab_pkg::CANDIDATES-1:0] load_own,
    input logic [hd_ftab_pkg::CANDIDATES-1:0][hd_pkg::SLOT_W-1:0] load_slots,
    input logic [hd_pkg::SLOT_W-1:0] load_free,
    // slots held against other inserts
    output logic [ENTRIES-1:0] held_valid,
    output logic [ENTRIES-1:0][hd_pkg::SLOT_W-1:0] held_slot,
    // candidates of each entry, which a relocation must not move meanwhile
    output logic [ENTRIES-1:0][hd_ftab_pkg::CANDIDATES-1:0][hd_pkg::SLOT_W-1:0] held_candidates,
    // key-line reads on the table port
    output logic read_valid,
    input logic read_ready,
    output hd_pkg::hd_mem_req_t read_req,
    input logic rsp_valid,
    // a response names its entry and bucket by tag, and only the key line's
    // validity and key are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input hd_pkg::hd_mem_rsp_t rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    // decided inserts to the work stage
    output logic done_valid,
    input logic done_take,
    output hd_pkg::hd_ftab_wb_t done_op,
    output logic [hd_pkg::SLOT_W-1:0] done_slot,
    // inserts whose read failed, to a mover
    output logic retry_valid,
    input logic retry_take,
    output hd_pkg::hd_ftab_wb_t retry_op
);
  import hd_pkg::*;
  import hd_ftab_pkg::*;

  localparam int OWN_BUCKETS = 2;

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  hd_ftab_wb_t                                            op            [ENTRIES];
  logic        [ENTRIES-1:0]                              valid;
  logic        [ENTRIES-1:0][OWN_BUCKETS-1:0]             to_read;
  logic        [ENTRIES-1:0][OWN_BUCKETS-1:0]             first;
  logic        [ENTRIES-1:0][OWN_BUCKETS-1:0]             both;
  logic        [ENTRIES-1:0][            1:0]             waiting;
  logic        [ENTRIES-1:0]                              found;
  logic        [ENTRIES-1:0]                              failed;
  logic        [ENTRIES-1:0][     SLOT_W-1:0]             found_slot;
  logic        [ENTRIES-1:0][ CANDIDATES-1:0][SLOT_W-1:0] slots;
  logic        [ENTRIES-1:0][     SLOT_W-1:0]             free_slot;

  logic        [INDEX_W-1:0]                              load_index;
  logic                                                   load_found;
  logic        [ENTRIES-1:0]                              issue_request;
  logic        [INDEX_W-1:0]                              issue_index;
  logic                                                   issue_found;
  logic        [ENTRIES-1:0]                              decided;
  logic        [ENTRIES-1:0]                              ready_request;
  logic        [ENTRIES-1:0]                              retry_request;
  logic        [INDEX_W-1:0]                              done_index;
  logic                                                   done_found;
  logic        [INDEX_W-1:0]                              retry_index;
  logic                                                   issue;
  logic                                                   issue_bucket;

  hd_prio_enc #(
      .N(ENTRIES)
  ) u_free (
      .request(~valid),
      .index  (load_index),
      .found  (load_found)
  );

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      issue_request[entry] = valid[entry] && (to_read[entry] != '0);
      decided[entry] = valid[entry] && (to_read[entry] == '0) && (waiting[entry] == '0);
      ready_request[entry] = decided[entry] && !(failed[entry] && !found[entry]);
      retry_request[entry] = decided[entry] && failed[entry] && !found[entry];
    end
  end

  hd_prio_enc #(
      .N(ENTRIES)
  ) u_issue (
      .request(issue_request),
      .index  (issue_index),
      .found  (issue_found)
  );

  hd_prio_enc #(
      .N(ENTRIES)
  ) u_done (
      .request(ready_request),
      .index  (done_index),
      .found  (done_found)
  );

  // A failed entry waits for a mover apart from the decided ones, so an
  // entry that a mover waits for is never held behind it
  hd_prio_enc #(
      .N(ENTRIES)
  ) u_retry (
      .request(retry_request),
      .index  (retry_index),
      .found  (retry_valid)
  );

  assign empty = (valid == '0) && !read_valid;
  assign load_ready = load_found;
  assign held_valid = valid & ~retry_request;
  assign held_slot = free_slot;
  assign held_candidates = slots;

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------

  // A read waits in its own register, so it stays unchanged until taken
  assign issue = issue_found && (!read_valid || read_ready);
  assign issue_bucket = !to_read[issue_index][0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else if (issue) begin
      read_valid <= 1'b1;
    end else if (read_ready) begin
      read_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      read_req <= '0;
      read_req.line            <= table_line_base + HBM_LINE_ADDR_W'(
          {slots[issue_index][{issue_bucket, first[issue_index][issue_bucket]}], 1'b0});
      read_req.lines_minus_one <= both[issue_index][issue_bucket] ? 2'd2 : 2'd0;
      read_req.tag <= {TAG_GROUP_WBACK, INDEX_W'(issue_index), issue_bucket};
      read_req.group_last <= 1'b1;
    end
  end

  // Responses name the entry and the bucket in the tag. A read of both slots
  // of a bucket returns the key line, state line and key line of its slots,
  // and the state line is skipped.
  logic         [INDEX_W-1:0] rsp_index;
  logic                       rsp_bucket;
  logic         [        1:0] rsp_candidate;
  logic                       rsp_key;
  /* verilator lint_off UNUSEDSIGNAL */
  hd_key_line_t               rsp_key_line;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       rsp_match;

  assign rsp_index = rsp.tag[1+:INDEX_W];
  assign rsp_bucket = rsp.tag[0];
  assign rsp_candidate = {rsp_bucket, first[rsp_index][rsp_bucket] || (rsp.index == 2'd2)};
  assign rsp_key = rsp.index != 2'd1;
  assign rsp_key_line = rsp.data;
  assign rsp_match = rsp_key && !rsp.error && rsp_key_line.flags[KEY_LINE_VALID] &&
      (rsp_key_line.key == op[rsp_index].record.key_line.key);

  // ---------------------------------------------------------------------------
  // Entry updates
  // ---------------------------------------------------------------------------

  logic take;
  logic retry_taken;

  assign take = done_found && done_take;
  assign retry_taken = retry_valid && retry_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (load && (load_index == INDEX_W'(entry))) begin
          valid[entry] <= 1'b1;
        end else if ((take && (done_index == INDEX_W'(entry))) ||
                     (retry_taken && (retry_index == INDEX_W'(entry)))) begin
          valid[entry] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (load && (load_index == INDEX_W'(entry))) begin
        op[entry] <= load_op;
        for (int bucket = 0; bucket < OWN_BUCKETS; bucket++) begin
          to_read[entry][bucket] <= load_own[2*bucket] || load_own[2*bucket+1];
          first[entry][bucket]   <= !load_own[2*bucket];
          both[entry][bucket]    <= load_own[2*bucket] && load_own[2*bucket+1];
        end
        waiting[entry]   <= '0;
        found[entry]     <= 1'b0;
        failed[entry]    <= 1'b0;
        slots[entry]     <= load_slots;
        free_slot[entry] <= load_free;
      end else begin
        if (issue && (issue_index == INDEX_W'(entry))) begin
          to_read[entry][issue_bucket] <= 1'b0;
        end
        waiting[entry] <= waiting[entry] + 2'(issue && (issue_index == INDEX_W'(entry))) -
            2'(rsp_valid && rsp.last && (rsp_index == INDEX_W'(entry)));
        if (rsp_valid && (rsp_index == INDEX_W'(entry)) && rsp_match) begin
          found[entry]      <= 1'b1;
          found_slot[entry] <= slots[entry][rsp_candidate];
        end
        if (rsp_valid && (rsp_index == INDEX_W'(entry)) && rsp.error) begin
          failed[entry] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decided insert
  // ---------------------------------------------------------------------------

  assign done_valid = done_found;
  assign done_op    = op[done_index];
  assign done_slot  = found[done_index] ? found_slot[done_index] : free_slot[done_index];
  assign retry_op   = op[retry_index];

endmodule
