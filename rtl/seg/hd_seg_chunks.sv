// =============================================================================
// hd_seg_chunks.sv: chunk allocator, two-level bitmap
// =============================================================================

// A set bit is a free chunk. Words of 64 chunks sit in a RAM with one summary
// flop per word. Allocation takes bits from one word checked out into flops,
// so back-to-back allocations never touch the RAM. A checkout writes the word
// to zero, and frees to the checked-out word go to the flops. A checked-out
// word that the region no longer covers is written back to the RAM and no
// more is taken from it. The RAM is set to all free by a sweep after reset.
module hd_seg_chunks
  import hd_pkg::*;
  import hd_seg_pkg::*;
#(
    parameter int CHUNK_BITS = CHUNK_W
) (
    input  logic               clk,
    input  logic               rst_n,
    output logic               ready,
    // Allocation
    output logic               alloc_valid,
    output logic [CHUNK_W-1:0] alloc_chunk,
    input  logic               alloc_take,
    // Free
    input  logic               free_valid,
    output logic               free_ready,
    input  logic [CHUNK_W-1:0] free_chunk,
    // Region in use, a multiple of 64 chunks
    input  logic [  CHUNK_W:0] limit,
    // Free chunks of the whole table and of the region
    output logic [  CHUNK_W:0] free_count,
    output logic [  CHUNK_W:0] region_free_count
);

  localparam int WORD_SHIFT = $clog2(WORD_BITS);
  localparam int WORD_INDEX_W = CHUNK_BITS - WORD_SHIFT;
  localparam int WORDS = 1 << WORD_INDEX_W;
  localparam int GROUP_SIZE = (WORDS < WORD_BITS) ? WORDS : WORD_BITS;
  localparam int GROUPS = WORDS / GROUP_SIZE;
  localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int MEMBER_W = (GROUP_SIZE > 1) ? $clog2(GROUP_SIZE) : 1;
  localparam logic [CHUNK_W:0] TOTAL = (CHUNK_W + 1)'(1 << CHUNK_BITS);

  // ---------------------------------------------------------------------------
  // Reset sweep
  // ---------------------------------------------------------------------------

  logic                    sweep_active;
  logic [WORD_INDEX_W-1:0] sweep_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_active <= 1'b1;
      sweep_word   <= '0;
    end else if (sweep_active) begin
      sweep_word <= sweep_word + 1'b1;
      if (sweep_word == WORD_INDEX_W'(WORDS - 1)) begin
        sweep_active <= 1'b0;
      end
    end
  end

  assign ready = !sweep_active;

  // ---------------------------------------------------------------------------
  // Summary and word search
  // ---------------------------------------------------------------------------

  logic [       WORDS-1:0] summary;
  logic [       WORDS-1:0] in_region;
  logic [       WORDS-1:0] usable;
  logic [      GROUPS-1:0] group_any;
  logic [     GROUP_W-1:0] group_pick;
  logic                    group_found;
  logic                    group_valid;
  logic [     GROUP_W-1:0] group_index;
  logic [  GROUP_SIZE-1:0] member_bits;
  logic [    MEMBER_W-1:0] member_pick;
  logic                    member_found;
  logic [WORD_INDEX_W-1:0] candidate;

  // Words past the region are left free and never picked
  logic [  WORD_INDEX_W:0] limit_words;
  logic [      GROUPS-1:0] group_below;
  logic [      GROUPS-1:0] group_edge;
  logic [  GROUP_SIZE-1:0] member_below;

  assign limit_words = limit[CHUNK_BITS:WORD_SHIFT];

  always_ff @(posedge clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      group_below[group] <= (WORD_INDEX_W + 1)'(group * GROUP_SIZE + GROUP_SIZE) <= limit_words;
      group_edge[group] <= (WORD_INDEX_W + 1)'(group * GROUP_SIZE) < limit_words &&
          (WORD_INDEX_W + 1)'(group * GROUP_SIZE + GROUP_SIZE) > limit_words;
    end
    for (int member = 0; member < GROUP_SIZE; member++) begin
      member_below[member] <= MEMBER_W'(member) < MEMBER_W'(limit_words);
    end
  end

  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      in_region[word] = group_below[word/GROUP_SIZE] ||
          (group_edge[word/GROUP_SIZE] && member_below[word%GROUP_SIZE]);
    end
  end

  assign usable = summary & in_region;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_any <= '0;
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        group_any[group] <= |usable[group*GROUP_SIZE+:GROUP_SIZE];
      end
    end
  end

  hd_prio_enc #(
      .N(GROUPS)
  ) u_group (
      .request(group_any),
      .index  (group_pick),
      .found  (group_found)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid <= 1'b0;
    end else begin
      group_valid <= group_found;
    end
  end

  always_ff @(posedge clk) begin
    group_index <= group_pick;
  end

  // With one group the pick is idle, and its index is one past the bitmap
  // whenever no group is found
  if (GROUPS > 1) begin : g_member_select
    assign member_bits = usable[32'(group_index)*GROUP_SIZE+:GROUP_SIZE];
  end else begin : g_member_whole
    assign member_bits = usable;
  end

  hd_prio_enc #(
      .N(GROUP_SIZE)
  ) u_member (
      .request(member_bits),
      .index  (member_pick),
      .found  (member_found)
  );

  logic [WORD_INDEX_W-1:0] member_word;
  logic                    candidate_valid;

  if (GROUPS > 1) begin : g_two_level
    assign member_word = {group_index, member_pick};
  end else begin : g_one_level
    assign member_word = WORD_INDEX_W'(member_pick);
  end

  // The candidate is a cycle old. Its summary bit was set when it was
  // picked, so it is stale only if that cycle's write-back or checkout
  // cleared it. The stale bit is registered with the candidate, which keeps
  // a read of the whole summary off the checkout and the RAM address.
  logic candidate_stale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      candidate_valid <= 1'b0;
    end else begin
      candidate_valid <= group_valid && member_found;
    end
  end

  always_ff @(posedge clk) begin
    candidate <= member_word;
  end

  // ---------------------------------------------------------------------------
  // Checked-out word
  // ---------------------------------------------------------------------------

  logic                    cache_valid;
  logic                    cache_in_region;
  logic                    cache_return;
  logic [WORD_INDEX_W-1:0] cache_word;
  logic [   WORD_BITS-1:0] cache_bits;
  logic [  WORD_SHIFT-1:0] cache_pick;
  logic                    cache_found;
  logic                    checkout_busy;
  logic                    checkout_issue;
  logic                    take;
  logic                    free_take;
  logic                    free_to_cache;
  logic [WORD_INDEX_W-1:0] free_word;
  logic [  WORD_SHIFT-1:0] free_bit;

  hd_prio_enc #(
      .N(WORD_BITS)
  ) u_cache (
      .request(cache_bits),
      .index  (cache_pick),
      .found  (cache_found)
  );

  assign alloc_valid = cache_valid && cache_in_region && cache_found;
  assign alloc_chunk = CHUNK_W'({cache_word, cache_pick});
  assign take = alloc_valid && alloc_take;

  // The checkout waits for an empty cache, so one word is out at a time
  assign cache_return = ready && cache_valid && !cache_in_region;
  assign checkout_issue = ready && !checkout_busy && !alloc_valid && !cache_return &&
      candidate_valid && !candidate_stale;

  assign free_word = free_chunk[CHUNK_BITS-1:WORD_SHIFT];
  assign free_bit = free_chunk[WORD_SHIFT-1:0];
  assign free_ready = ready && !checkout_issue && !cache_return;
  assign free_take = free_valid && free_ready;
  assign free_to_cache = cache_valid && (free_word == cache_word);

  // ---------------------------------------------------------------------------
  // Word RAM, read-modify-write
  // ---------------------------------------------------------------------------

  logic                    op_valid;
  logic                    op_checkout;
  logic                    op_return;
  logic [WORD_INDEX_W-1:0] op_word;
  logic [  WORD_SHIFT-1:0] op_bit;
  logic                    last_valid;
  logic [WORD_INDEX_W-1:0] last_word;
  logic [   WORD_BITS-1:0] last_data;
  logic [   WORD_BITS-1:0] read_data;
  logic [   WORD_BITS-1:0] old_data;
  logic [   WORD_BITS-1:0] new_data;
  logic                    ram_write;
  logic [WORD_INDEX_W-1:0] ram_write_word;
  logic [   WORD_BITS-1:0] ram_write_data;
  logic                    issue;
  logic [WORD_INDEX_W-1:0] issue_word;

  assign issue = checkout_issue || cache_return || (free_take && !free_to_cache);
  assign issue_word = checkout_issue ? candidate : (cache_return ? cache_word : free_word);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
    end else begin
      op_valid <= issue;
    end
  end

  // Loaded every cycle and read only under op_valid. An enable on issue put
  // the checkout decision in front of 34 register enables.
  always_ff @(posedge clk) begin
    op_checkout <= checkout_issue;
    op_return   <= cache_return;
    op_word     <= issue_word;
    op_bit      <= free_bit;
  end

  // A read in the cycle of a write to its word returns the old word
  assign old_data = (last_valid && last_word == op_word) ? last_data : read_data;
  // A returned word takes the cache bits, which hold still until the next
  // checkout loads them
  always_comb begin
    if (op_checkout) begin
      new_data = '0;
    end else if (op_return) begin
      new_data = old_data | cache_bits;
    end else begin
      new_data = old_data | (WORD_BITS'(1) << op_bit);
    end
  end

  assign ram_write = sweep_active || op_valid;
  assign ram_write_word = sweep_active ? sweep_word : op_word;
  assign ram_write_data = sweep_active ? '1 : new_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
    end else begin
      last_valid <= op_valid;
    end
  end

  always_ff @(posedge clk) begin
    last_word <= op_word;
    last_data <= new_data;
  end

  hd_ram_1r1w #(
      .WIDTH(WORD_BITS),
      .DEPTH(WORDS)
  ) u_words (
      .clk          (clk),
      .write_enable (ram_write),
      .write_address(ram_write_word),
      .write_data   (ram_write_data),
      .read_enable  (issue),
      .read_address (issue_word),
      .read_data    (read_data)
  );

  // ---------------------------------------------------------------------------
  // Summary, cache and count
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    candidate_stale <= (checkout_issue && candidate == member_word) ||
        (op_valid && op_word == member_word && new_data == '0);
  end

  // The write-back of an operation comes before a checkout's clear of the
  // same word, so the checked-out word never shows as free
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      summary <= '1;
    end else begin
      if (op_valid) begin
        summary[op_word] <= new_data != '0;
      end
      if (checkout_issue) begin
        summary[candidate] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checkout_busy <= 1'b0;
      cache_valid   <= 1'b0;
    end else begin
      checkout_busy <= checkout_issue;
      if (op_valid && op_checkout) begin
        cache_valid <= 1'b1;
      end else if (cache_return) begin
        cache_valid <= 1'b0;
      end else if (take && (cache_bits & ~(WORD_BITS'(1) << cache_pick)) == '0 &&
                   !(free_take && free_to_cache)) begin
        cache_valid <= 1'b0;
      end
    end
  end

  // Region check of the checked-out word, a cycle behind the limit
  always_ff @(posedge clk) begin
    if (op_valid && op_checkout) begin
      cache_in_region <= (WORD_INDEX_W + 1)'(op_word) < limit_words;
    end else begin
      cache_in_region <= (WORD_INDEX_W + 1)'(cache_word) < limit_words;
    end
  end

  // The masks are selected after the shift, so that a free chunk or pick
  // that is unknown while idle leaves the bits alone in simulation
  logic [WORD_BITS-1:0] take_mask;
  logic [WORD_BITS-1:0] free_mask;

  assign take_mask = take ? WORD_BITS'(1) << cache_pick : '0;
  assign free_mask = (free_take && free_to_cache) ? WORD_BITS'(1) << free_bit : '0;

  always_ff @(posedge clk) begin
    if (op_valid && op_checkout) begin
      cache_word <= op_word;
      cache_bits <= old_data;
    end else begin
      cache_bits <= (cache_bits & ~take_mask) | free_mask;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_count <= TOTAL;
    end else begin
      free_count <= free_count + (CHUNK_W + 1)'(free_take) - (CHUNK_W + 1)'(take);
    end
  end

  // Free chunks inside the region. A change of the limit moves the count
  // by the chunks it adds or removes, so the count is exact when no chunk
  // past the new limit is held, and low by those chunks otherwise.
  logic [  CHUNK_W:0] limit_before;
  logic [CHUNK_W+1:0] region_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_before <= TOTAL;
      region_free  <= (CHUNK_W + 2)'(TOTAL);
    end else begin
      limit_before <= limit;
      region_free  <= region_free + (CHUNK_W + 2)'(free_take) - (CHUNK_W + 2)'(take) +
          (CHUNK_W + 2)'(limit) - (CHUNK_W + 2)'(limit_before);
    end
  end

  assign region_free_count = region_free[CHUNK_W+1] ? '0 : region_free[CHUNK_W:0];

endmodule
