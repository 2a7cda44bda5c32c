// =============================================================================
// hd_mem_rcmp.sv: read compare against the write queue and poisoned table
// =============================================================================

// A write takes two cycles from its accept to its queue entry, so a read
// waits two cycles before its compare in R3. It then sees exactly the writes
// accepted up to its own accept cycle, and may see newer ones through merges.
// R3 compares the read's lines with every entry and pins each entry it hits.
// R4 encodes the hits per line and decides whether HBM is read at all.
module hd_mem_rcmp
  import hd_pkg::*;
  import hd_mem_pkg::*;
(
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                                                     read_valid,
    input  hd_mem_read_t                                             read_req,
    // Write queue
    input  logic           [       ENTRIES-1:0]                      entry_match,
    input  logic           [       ENTRIES-1:0][HBM_LINE_ADDR_W-1:0] entry_line,
    input  logic           [       ENTRIES-1:0]                      entry_full,
    input  logic           [       ENTRIES-1:0]                      entry_held,
    output logic           [       ENTRIES-1:0]                      pin_add,
    // Poisoned table
    input  logic           [POISON_ENTRIES-1:0]                      poison_valid,
    input  logic           [POISON_ENTRIES-1:0][HBM_LINE_ADDR_W-1:0] poison_line,
    // Outcome
    output logic                                                     lookup_valid,
    output hd_mem_lookup_t                                           lookup
);

  // ---------------------------------------------------------------------------
  // R1 and R2: wait for the writes accepted with the read
  // ---------------------------------------------------------------------------

  logic                       r1_valid;
  hd_mem_read_t               r1;
  logic                       r2_valid;
  hd_mem_read_t               r2;
  logic         [BLOCK_W-1:0] r2_next_block;
  logic                       r3_valid;
  hd_mem_read_t               r3;
  logic         [BLOCK_W-1:0] r3_next_block;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
      r2_valid <= 1'b0;
      r3_valid <= 1'b0;
    end else begin
      r1_valid <= read_valid;
      r2_valid <= r1_valid;
      r3_valid <= r2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      r1 <= read_req;
    end
    if (r1_valid) begin
      r2            <= r1;
      r2_next_block <= r1.line[HBM_LINE_ADDR_W-1:LINE_INDEX_W] + 1'b1;
    end
    if (r2_valid) begin
      r3            <= r2;
      r3_next_block <= r2_next_block;
    end
  end

  // ---------------------------------------------------------------------------
  // R3: compare
  // ---------------------------------------------------------------------------

  logic [       ENTRIES-1:0][LINE_INDEX_W-1:0] entry_index;
  logic [       ENTRIES-1:0]                   entry_hit;
  logic [POISON_ENTRIES-1:0]                   poison_hit;
  logic                                        r3_poisoned;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry_cam
    assign entry_index[e] = line_offset(entry_line[e][LINE_INDEX_W-1:0], r3.line[LINE_INDEX_W-1:0]);
    assign entry_hit[e] = r3_valid && entry_match[e] && line_in_read(
        entry_line[e], r3.line, r3_next_block, r3.lines_minus_one
    );
  end

  for (genvar p = 0; p < POISON_ENTRIES; p++) begin : g_poison_cam
    assign poison_hit[p] = poison_valid[p] && line_in_read(
        poison_line[p], r3.line, r3_next_block, r3.lines_minus_one
    );
  end

  assign r3_poisoned = (|poison_hit) || (|(entry_hit & entry_held));
  assign pin_add = entry_hit;

  // ---------------------------------------------------------------------------
  // R4: encode per line
  // ---------------------------------------------------------------------------

  logic                                           r4_valid;
  hd_mem_read_t                                   r4;
  logic         [  ENTRIES-1:0]                   r4_hit;
  logic         [  ENTRIES-1:0]                   r4_full;
  logic         [  ENTRIES-1:0][LINE_INDEX_W-1:0] r4_index;
  logic                                           r4_poisoned;
  logic         [MAX_LINES-1:0]                   line_hit;
  logic         [MAX_LINES-1:0]                   line_full;
  logic         [MAX_LINES-1:0][     ENTRY_W-1:0] line_entry;
  logic         [MAX_LINES-1:0]                   line_used;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r4_valid <= 1'b0;
    end else begin
      r4_valid <= r3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (r3_valid) begin
      r4          <= r3;
      r4_hit      <= entry_hit;
      r4_full     <= entry_hit & entry_full;
      r4_poisoned <= r3_poisoned;
      r4_index    <= entry_index;
    end
  end

  // One entry per line at most, so the encode is an OR
  always_comb begin
    line_hit   = '0;
    line_full  = '0;
    line_entry = '0;
    for (int k = 0; k < MAX_LINES; k++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (r4_hit[e] && (r4_index[e] == LINE_INDEX_W'(k))) begin
          line_hit[k]   = 1'b1;
          line_full[k]  = line_full[k] | r4_full[e];
          line_entry[k] = line_entry[k] | ENTRY_W'(e);
        end
      end
      line_used[k] = LINE_INDEX_W'(k) <= r4.lines_minus_one;
    end
  end

  assign lookup_valid = r4_valid;
  assign lookup.client = r4.client;
  assign lookup.tag = r4.tag;
  assign lookup.slot = r4.slot;
  assign lookup.line = r4.line;
  assign lookup.lines_minus_one = r4.lines_minus_one;
  assign lookup.hit = line_hit & line_used;
  assign lookup.entry = line_entry;
  assign lookup.poisoned = r4_poisoned;
  assign lookup.need_hbm = !r4_poisoned && ((line_full | ~line_used) != '1);

endmodule
