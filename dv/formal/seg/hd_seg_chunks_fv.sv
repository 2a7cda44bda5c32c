// =============================================================================
// hd_seg_chunks_fv.sv: chunk allocator proof harness
// =============================================================================

// One chunk, chosen by the solver and fixed for the run, is followed through
// takes and frees. A proof for an arbitrary chunk holds for every chunk. The
// region limit is chosen by the solver in every cycle.
module hd_seg_chunks_fv
  import hd_pkg::*;
  import hd_seg_pkg::*;
#(
    parameter int CHUNK_BITS     = 8,
    parameter int PROGRESS_BOUND = 6
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  alloc_take,
    input logic                  free_valid,
    input logic [   CHUNK_W-1:0] free_chunk,
    input logic [CHUNK_BITS-1:0] watch_chunk,
    input logic [   CHUNK_W:0] limit
);

  localparam int TOTAL = 1 << CHUNK_BITS;
  localparam int WORD_SHIFT = $clog2(WORD_BITS);
  localparam int WORD_INDEX_W = CHUNK_BITS - WORD_SHIFT;
  localparam int WORDS = 1 << WORD_INDEX_W;
  localparam int STARVED_W = $clog2(PROGRESS_BOUND + 1);
  // Cycles for the word search to follow a new limit
  localparam int QUIET = 4;

  logic               ready;
  logic               alloc_valid;
  logic [CHUNK_W-1:0] alloc_chunk;
  logic               free_ready;
  logic [  CHUNK_W:0] free_count;

  hd_seg_chunks #(
      .CHUNK_BITS(CHUNK_BITS)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .ready      (ready),
      .alloc_valid(alloc_valid),
      .alloc_chunk(alloc_chunk),
      .alloc_take (alloc_take),
      .free_valid (free_valid),
      .free_ready (free_ready),
      .free_chunk (free_chunk),
      .limit            (limit),
      .free_count       (free_count),
      .region_free_count()
  );

  // ---------------------------------------------------------------------------
  // Watched chunk
  // ---------------------------------------------------------------------------
  // The initial value marks the first state of every trace
  /* verilator lint_off PROCASSINIT */
  logic                    first_cycle = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic                    take;
  logic                    free_take;
  logic                    take_watched;
  logic                    free_watched;
  logic                    watched_taken;
  logic [       CHUNK_W:0] used;
  logic [WORD_INDEX_W-1:0] watch_word;
  logic [  WORD_SHIFT-1:0] watch_bit;
  logic [  CHUNK_BITS-1:0] watch_chunk_last;

  assign take         = alloc_valid && alloc_take;
  assign free_take    = free_valid && free_ready;
  assign take_watched = take && alloc_chunk == CHUNK_W'(watch_chunk);
  assign free_watched = free_take && free_chunk == CHUNK_W'(watch_chunk);
  assign watch_word   = watch_chunk[CHUNK_BITS-1:WORD_SHIFT];
  assign watch_bit    = watch_chunk[WORD_SHIFT-1:0];

  always_ff @(posedge clk) begin
    first_cycle      <= 1'b0;
    watch_chunk_last <= watch_chunk;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watched_taken <= 1'b0;
      used          <= '0;
    end else begin
      watched_taken <= (watched_taken && !free_watched) || take_watched;
      used          <= used + (CHUNK_W + 1)'(take) - (CHUNK_W + 1)'(free_take);
    end
  end

  // ---------------------------------------------------------------------------
  // Interface rules
  // ---------------------------------------------------------------------------
  // Only the watched chunk is limited to frees after its take, so every other
  // chunk may be freed at any time, twice or never taken.
  m_watch_fixed :
  assume property (@(posedge clk) first_cycle || watch_chunk == watch_chunk_last);

  m_reset_first :
  assume property (@(posedge clk) !first_cycle || !rst_n);

  m_free_in_store :
  assume property (@(posedge clk) !free_valid || 32'(free_chunk) < TOTAL);

  m_limit_words :
  assume property (@(posedge clk) limit[WORD_SHIFT-1:0] == '0 && 32'(limit) <= TOTAL);

  m_free_taken :
  assume property (@(posedge clk) !free_valid || free_chunk != CHUNK_W'(watch_chunk)
      || watched_taken);

  // ---------------------------------------------------------------------------
  // The allocator's hold on the watched chunk
  // ---------------------------------------------------------------------------
  logic [WORD_BITS-1:0] ram_word;
  logic [WORD_BITS-1:0] pending_word;
  logic                 held_in_cache;
  logic                 held_in_checkout;
  logic                 held_in_ram;
  logic [          1:0] holds;

  assign ram_word = u_dut.u_words.u_fv_words.packed_words[watch_word];

  // An operation on the word in flight stands for the RAM word it will write
  assign pending_word = (u_dut.op_valid && u_dut.op_word == watch_word) ? u_dut.new_data : ram_word;
  assign held_in_cache = u_dut.cache_valid && u_dut.cache_word == watch_word
      && u_dut.cache_bits[watch_bit];
  assign held_in_checkout = u_dut.op_valid && u_dut.op_checkout && u_dut.op_word == watch_word
      && u_dut.old_data[watch_bit];
  assign held_in_ram = pending_word[watch_bit];
  assign holds = 2'(held_in_cache) + 2'(held_in_checkout) + 2'(held_in_ram);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic                    starved;
  logic [   STARVED_W-1:0] starved_run;
  logic [      CHUNK_W:0] limit_last;
  logic [            2:0] limit_quiet;
  logic [WORD_INDEX_W:0] limit_last_words;

  always_ff @(posedge clk) begin
    limit_last <= limit;
    if (first_cycle || limit != limit_last) begin
      limit_quiet <= '0;
    end else if (limit_quiet != 3'(QUIET)) begin
      limit_quiet <= limit_quiet + 1'b1;
    end
  end

  assign limit_last_words = limit_last[CHUNK_BITS:WORD_SHIFT];

  // The watched chunk, free and inside a region that has held still, is
  // offered or another chunk is
  assign starved = ready && !alloc_valid && !watched_taken && limit_quiet == 3'(QUIET) &&
      32'(watch_chunk) < 32'(limit);

  always_ff @(posedge clk) begin
    if (!rst_n || !starved) begin
      starved_run <= '0;
    end else if (starved_run != STARVED_W'(PROGRESS_BOUND)) begin
      starved_run <= starved_run + 1'b1;
    end
  end

  a_offer_free :
  assert property (@(posedge clk) !rst_n || !alloc_valid
      || (32'(alloc_chunk) < TOTAL && !(alloc_chunk == CHUNK_W'(watch_chunk)
      && watched_taken)));

  a_held_once :
  assert property (@(posedge clk) !rst_n || !ready || holds == (watched_taken ? 2'd0 : 2'd1));

  a_offer_in_region :
  assert property (@(posedge clk) !rst_n || first_cycle || !alloc_valid || limit != limit_last
      || 32'(alloc_chunk) < 32'(limit));

  a_count :
  assert property (@(posedge clk) !rst_n || !ready || free_count == (CHUNK_W + 1)'(TOTAL) - used);

  a_progress :
  assert property (@(posedge clk) !rst_n || !starved || starved_run < STARVED_W'(PROGRESS_BOUND));

  // ---------------------------------------------------------------------------
  // Invariants for induction
  // ---------------------------------------------------------------------------
  // An operation reads the word as the last write left it
  h_read_current :
  assert property (@(posedge clk) !rst_n || !u_dut.op_valid || u_dut.op_word != watch_word
      || u_dut.old_data == ram_word);

  h_forward_current :
  assert property (@(posedge clk) !rst_n || !u_dut.last_valid || u_dut.last_word != watch_word
      || u_dut.last_data == ram_word);

  for (genvar word = 0; word < WORDS; word++) begin : g_word
    h_summary :
    assert property (@(posedge clk) !rst_n || !ready
        || (u_dut.op_valid && u_dut.op_word == WORD_INDEX_W'(word))
        || u_dut.summary[word] == (u_dut.u_words.u_fv_words.packed_words[word] != '0));
  end

  h_sweep :
  assert property (@(posedge clk) !rst_n || ready || watch_word >= u_dut.sweep_word
      || ram_word == '1);

  // The region flags follow the limit a cycle late
  for (genvar word = 0; word < WORDS; word++) begin : g_region
    h_region :
    assert property (@(posedge clk) first_cycle
        || u_dut.in_region[word] == ((WORD_INDEX_W + 1)'(word) < limit_last_words));
  end

  h_cache_region :
  assert property (@(posedge clk) first_cycle
      || u_dut.cache_in_region == ((WORD_INDEX_W + 1)'(u_dut.cache_word) < limit_last_words));

  h_cache_filled :
  assert property (@(posedge clk) !rst_n || !u_dut.cache_valid || u_dut.cache_bits != '0);

  h_idle_in_sweep :
  assert property (@(posedge clk) !rst_n || ready
      || (!u_dut.op_valid && !u_dut.cache_valid && !u_dut.last_valid && !watched_taken));

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  logic watched_freed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watched_freed <= 1'b0;
    end else if (free_watched) begin
      watched_freed <= 1'b1;
    end
  end

  c_taken_again :
  cover property (@(posedge clk) rst_n && take_watched && watched_freed);

  c_free_to_cache :
  cover property (@(posedge clk) rst_n && free_watched && u_dut.free_to_cache);

  c_free_with_take :
  cover property (@(posedge clk) rst_n && free_watched && take);

  c_word_returned :
  cover property (@(posedge clk) rst_n && u_dut.op_valid && u_dut.op_return
      && u_dut.op_word == watch_word && u_dut.cache_bits[watch_bit]);

endmodule

// The word RAM is built from flops at these sizes
bind hd_ram_1r1w hd_ram_fv_words #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fv_words (.words(g_flops.memory));
