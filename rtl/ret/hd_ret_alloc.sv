// =============================================================================
// hd_ret_alloc.sv: page or retainer allocator, three-level bitmap
// =============================================================================

// A set bit is a free index. Words of 64 indices sit in a RAM, the free flags
// of each group of 64 words in a line of a summary RAM, and one flop per
// group tells whether its line has a flag set. Allocation takes bits from one
// word checked out into flops, so back-to-back allocations never touch the
// RAMs. A sweep after reset or a clear marks the indices from 1 to limit - 1
// free, so index 0 is never handed out.
module hd_ret_alloc
  import hd_pkg::*;
#(
    parameter int INDEX_BITS = RET_PAGE_BITS
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  clear,
    input  logic [  INDEX_BITS:0] limit,
    output logic                  ready,
    // Allocation
    output logic                  alloc_valid,
    output logic [INDEX_BITS-1:0] alloc_index,
    input  logic                  alloc_take,
    // Free
    input  logic                  free_valid,
    output logic                  free_ready,
    input  logic [INDEX_BITS-1:0] free_index,
    // Level
    output logic [  INDEX_BITS:0] free_count
);

  localparam int WORD_BITS = 64;
  localparam int WORD_SHIFT = $clog2(WORD_BITS);
  localparam int WORD_INDEX_W = INDEX_BITS - WORD_SHIFT;
  localparam int WORDS = 1 << WORD_INDEX_W;
  localparam int GROUP_SIZE = (WORDS < WORD_BITS) ? WORDS : WORD_BITS;
  localparam int GROUPS = WORDS / GROUP_SIZE;
  localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int MEMBER_W = (GROUP_SIZE > 1) ? $clog2(GROUP_SIZE) : 1;

  // Word number to its group and its place in the group
  function automatic logic [GROUP_W-1:0] group_of(logic [WORD_INDEX_W-1:0] word);
    return GROUP_W'(word >> MEMBER_W);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [MEMBER_W-1:0] member_of(logic [WORD_INDEX_W-1:0] word);
    return MEMBER_W'(word);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Sweep
  // ---------------------------------------------------------------------------

  logic                    sweep_active;
  logic [WORD_INDEX_W-1:0] sweep_word;
  logic [    INDEX_BITS:0] sweep_limit;
  logic [   WORD_BITS-1:0] sweep_data;
  logic [    INDEX_BITS:0] sweep_base;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      sweep_active <= 1'b1;
      sweep_word   <= '0;
    end else if (sweep_active) begin
      sweep_word <= sweep_word + 1'b1;
      if (sweep_word == WORD_INDEX_W'(WORDS - 1)) begin
        sweep_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      if (limit > (INDEX_BITS + 1)'(WORDS * WORD_BITS)) begin
        sweep_limit <= (INDEX_BITS + 1)'(WORDS * WORD_BITS);
      end else if (limit == '0) begin
        sweep_limit <= (INDEX_BITS + 1)'(1);
      end else begin
        sweep_limit <= limit;
      end
    end
  end

  assign sweep_base = {1'b0, sweep_word, WORD_SHIFT'(0)};

  always_comb begin
    for (int bit_index = 0; bit_index < WORD_BITS; bit_index++) begin
      sweep_data[bit_index] = sweep_base + (INDEX_BITS + 1)'(bit_index) < sweep_limit;
    end
    if (sweep_word == '0) begin
      sweep_data[0] = 1'b0;
    end
  end

  assign ready = !sweep_active;

  // ---------------------------------------------------------------------------
  // Checked-out word
  // ---------------------------------------------------------------------------

  logic [WORD_INDEX_W-1:0] candidate;
  logic                    candidate_valid;
  logic                    cache_valid;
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

  assign alloc_valid = ready && cache_valid && cache_found;
  assign alloc_index = {cache_word, cache_pick};
  assign take = alloc_valid && alloc_take;

  // The checkout waits for an empty cache, so one word is out at a time
  assign checkout_issue = ready && !checkout_busy && !(cache_valid && cache_found) &&
      candidate_valid;

  assign free_word = free_index[INDEX_BITS-1:WORD_SHIFT];
  assign free_bit = free_index[WORD_SHIFT-1:0];
  assign free_ready = ready && !checkout_issue;
  assign free_take = free_valid && free_ready;
  assign free_to_cache = cache_valid && (free_word == cache_word);

  // ---------------------------------------------------------------------------
  // Word RAM, read-modify-write
  // ---------------------------------------------------------------------------

  logic                    op_valid;
  logic                    op_checkout;
  logic [WORD_INDEX_W-1:0] op_word;
  logic [  WORD_SHIFT-1:0] op_bit;
  logic                    last_valid;
  logic                    last_checkout;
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

  assign issue = checkout_issue || (free_take && !free_to_cache);
  assign issue_word = checkout_issue ? candidate : free_word;

  always_ff @(posedge clk) begin
    if (!rst_n || sweep_active) begin
      op_valid <= 1'b0;
    end else begin
      op_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      op_checkout <= checkout_issue;
      op_word     <= issue_word;
      op_bit      <= free_bit;
    end
  end

  // A read in the cycle of a write to its word returns the old word
  assign old_data = (last_valid && last_word == op_word) ? last_data : read_data;
  assign new_data = op_checkout ? '0 : (old_data | (WORD_BITS'(1) << op_bit));

  assign ram_write = sweep_active || op_valid;
  assign ram_write_word = sweep_active ? sweep_word : op_word;
  assign ram_write_data = sweep_active ? sweep_data : new_data;

  always_ff @(posedge clk) begin
    if (!rst_n || sweep_active) begin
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
  // Word search
  // ---------------------------------------------------------------------------

  logic [      GROUPS-1:0] group_any;
  logic [     GROUP_W-1:0] group_pick;
  logic                    group_found;
  logic                    search_valid;
  logic [     GROUP_W-1:0] search_group;
  logic                    line_valid;
  logic [     GROUP_W-1:0] line_group;
  logic [  GROUP_SIZE-1:0] line_bits;
  logic [  GROUP_SIZE-1:0] line_open;
  logic [    MEMBER_W-1:0] member_pick;
  logic                    member_found;
  logic [WORD_INDEX_W-1:0] member_word;

  hd_prio_enc #(
      .N(GROUPS)
  ) u_group (
      .request(group_any),
      .index  (group_pick),
      .found  (group_found)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || sweep_active) begin
      search_valid <= 1'b0;
      line_valid   <= 1'b0;
    end else begin
      search_valid <= group_found;
      line_valid   <= search_valid;
    end
  end

  always_ff @(posedge clk) begin
    search_group <= group_pick;
    line_group   <= search_group;
  end

  // The summary line read two cycles ago misses the clear of a word checked
  // out since, because that clear is written with the checkout's operation.
  // Those words are masked here, so a word is never offered twice.
  always_comb begin
    line_open = line_bits;
    if (checkout_issue && group_of(candidate) == line_group) begin
      line_open[member_of(candidate)] = 1'b0;
    end
    if (op_valid && op_checkout && group_of(op_word) == line_group) begin
      line_open[member_of(op_word)] = 1'b0;
    end
    if (last_valid && last_checkout && group_of(last_word) == line_group) begin
      line_open[member_of(last_word)] = 1'b0;
    end
  end

  hd_prio_enc #(
      .N(GROUP_SIZE)
  ) u_member (
      .request(line_open),
      .index  (member_pick),
      .found  (member_found)
  );

  if (GROUPS > 1) begin : g_two_level
    assign member_word = {line_group, member_pick};
  end else begin : g_one_level
    assign member_word = WORD_INDEX_W'(member_pick);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || sweep_active) begin
      candidate_valid <= 1'b0;
    end else begin
      candidate_valid <= line_valid && member_found;
    end
  end

  always_ff @(posedge clk) begin
    candidate <= member_word;
  end

  // ---------------------------------------------------------------------------
  // Summary lines, read-modify-write
  // ---------------------------------------------------------------------------

  // A summary line holds the free flags of the words of one group. The sweep
  // gathers a line and writes it after the group's last word. An operation
  // reads its line at issue and writes the line back with its word's flag,
  // beside its word, and takes the line of the operation before it when both
  // fall in one group.
  logic [  GROUP_SIZE-1:0] sweep_line;
  logic [  GROUP_SIZE-1:0] sweep_line_next;
  logic                    sweep_line_write;
  logic [  GROUP_SIZE-1:0] op_line_read;
  logic [  GROUP_SIZE-1:0] op_line_old;
  logic [  GROUP_SIZE-1:0] op_line_new;
  logic [  GROUP_SIZE-1:0] last_line;
  logic                    line_write;
  logic [     GROUP_W-1:0] line_write_group;
  logic [  GROUP_SIZE-1:0] line_write_data;

  always_comb begin
    sweep_line_next = sweep_line;
    sweep_line_next[member_of(sweep_word)] = sweep_data != '0;
  end

  assign sweep_line_write = sweep_active && member_of(sweep_word) == MEMBER_W'(GROUP_SIZE - 1);

  always_ff @(posedge clk) begin
    sweep_line <= sweep_line_next;
  end

  assign op_line_old = (last_valid && group_of(last_word) == group_of(op_word)) ? last_line :
      op_line_read;

  always_comb begin
    op_line_new = op_line_old;
    op_line_new[member_of(op_word)] = new_data != '0;
  end

  always_ff @(posedge clk) begin
    last_checkout <= op_checkout;
    last_line     <= op_line_new;
  end

  assign line_write = sweep_line_write || op_valid;
  assign line_write_group = sweep_active ? group_of(sweep_word) : group_of(op_word);
  assign line_write_data = sweep_active ? sweep_line_next : op_line_new;

  hd_ram_2r1w #(
      .WIDTH(GROUP_SIZE),
      .DEPTH(GROUPS)
  ) u_summary (
      .clk           (clk),
      .write_enable  (line_write),
      .write_address (line_write_group),
      .write_data    (line_write_data),
      .read_enable_a (issue),
      .read_address_a(group_of(issue_word)),
      .read_data_a   (op_line_read),
      .read_enable_b (search_valid),
      .read_address_b(search_group),
      .read_data_b   (line_bits)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_any <= '0;
    end else if (line_write) begin
      group_any[line_write_group] <= line_write_data != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Cache and count
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n || sweep_active) begin
      checkout_busy <= 1'b0;
      cache_valid   <= 1'b0;
    end else begin
      checkout_busy <= checkout_issue;
      if (op_valid && op_checkout) begin
        cache_valid <= 1'b1;
      end else if (take && (cache_bits & ~(WORD_BITS'(1) << cache_pick)) == '0 &&
                   !(free_take && free_to_cache)) begin
        cache_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid && op_checkout) begin
      cache_word <= op_word;
      cache_bits <= old_data;
    end else begin
      cache_bits <= (cache_bits & ~((take ? WORD_BITS'(1) : '0) << cache_pick)) |
          ((free_take && free_to_cache ? WORD_BITS'(1) : '0) << free_bit);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      free_count <= '0;
    end else if (sweep_active) begin
      free_count <= sweep_limit - 1'b1;
    end else begin
      free_count <= free_count + (INDEX_BITS + 1)'(free_take) - (INDEX_BITS + 1)'(take);
    end
  end

endmodule
