// =============================================================================
// hd_seg_chunks_fv_chk.sv: chunk allocator proof properties for simulation
// =============================================================================

// The simulator follows every chunk, where the proof follows one chosen
// chunk. The hold is checked for two chunks a cycle, the chunk last freed and
// one that steps through the store.
module hd_seg_chunks_fv_chk
  import hd_pkg::*;
  import hd_seg_pkg::*;
#(
    parameter  int CHUNK_BITS     = CHUNK_W,
    parameter  int PROGRESS_BOUND = 6,
    localparam int WORD_SHIFT     = $clog2(WORD_BITS),
    localparam int WORD_INDEX_W   = CHUNK_BITS - WORD_SHIFT
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    ready,
    input logic                    alloc_valid,
    input logic [     CHUNK_W-1:0] alloc_chunk,
    input logic                    alloc_take,
    input logic                    free_valid,
    input logic                    free_ready,
    input logic [     CHUNK_W-1:0] free_chunk,
    input logic [       CHUNK_W:0] free_count,
    input logic [       CHUNK_W:0] limit,
    input logic [       CHUNK_W:0] region_free_count,
    // Internals
    input logic                    ram_write,
    input logic [WORD_INDEX_W-1:0] ram_write_word,
    input logic [   WORD_BITS-1:0] ram_write_data,
    input logic                    op_valid,
    input logic                    op_checkout,
    input logic [WORD_INDEX_W-1:0] op_word,
    input logic [   WORD_BITS-1:0] old_data,
    input logic [   WORD_BITS-1:0] new_data,
    input logic                    cache_valid,
    input logic [WORD_INDEX_W-1:0] cache_word,
    input logic [   WORD_BITS-1:0] cache_bits
);

  localparam int TOTAL = 1 << CHUNK_BITS;
  localparam int WORDS = 1 << WORD_INDEX_W;

  // ---------------------------------------------------------------------------
  // Taken chunks and a copy of the word RAM
  // ---------------------------------------------------------------------------
  logic [     TOTAL-1:0] taken;
  logic [     CHUNK_W:0] used;
  logic [ WORD_BITS-1:0] ram_copy    [WORDS];
  logic                  take;
  logic                  free_take;
  logic [CHUNK_BITS-1:0] check_chunk;

  assign take      = alloc_valid && alloc_take;
  assign free_take = free_valid && free_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      // The whole store is cleared at once, a replication of 2^18 bits
      /* verilator lint_off WIDTHCONCAT */
      taken       <= '0;
      /* verilator lint_on WIDTHCONCAT */
      used        <= '0;
      check_chunk <= '0;
    end else begin
      if (take) begin
        taken[alloc_chunk[CHUNK_BITS-1:0]] <= 1'b1;
      end
      if (free_take) begin
        taken[free_chunk[CHUNK_BITS-1:0]] <= 1'b0;
      end
      used        <= used + (CHUNK_W + 1)'(take) - (CHUNK_W + 1)'(free_take);
      check_chunk <= check_chunk + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_write) begin
      ram_copy[ram_write_word] <= ram_write_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Hold on a chunk
  // ---------------------------------------------------------------------------
  // Counts the places that offer the chunk: the checked-out word, a checkout
  // in flight, and the RAM word as an operation in flight will leave it
  function automatic logic [1:0] holds_of(logic [CHUNK_BITS-1:0] chunk);
    logic [WORD_INDEX_W-1:0] word;
    logic [  WORD_SHIFT-1:0] bit_index;
    logic [   WORD_BITS-1:0] pending_word;
    word = chunk[CHUNK_BITS-1:WORD_SHIFT];
    bit_index = chunk[WORD_SHIFT-1:0];
    pending_word = (op_valid && op_word == word) ? new_data : ram_copy[word];
    return 2'(cache_valid && cache_word == word && cache_bits[bit_index])
        + 2'(op_valid && op_checkout && op_word == word && old_data[bit_index])
        + 2'(pending_word[bit_index]);
  endfunction

  // The holds are nets, so that the assertions sample them like the other
  // signals. A function call in an assertion reads its module's variables
  // after the clock edge.
  logic [CHUNK_BITS-1:0] freed_chunk;
  logic [           1:0] check_holds;
  logic [           1:0] freed_holds;

  assign check_holds = holds_of(check_chunk);
  assign freed_holds = holds_of(freed_chunk);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freed_chunk <= '0;
    end else if (free_take) begin
      freed_chunk <= free_chunk[CHUNK_BITS-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // A free chunk of the region is offered within the bound once the limit
  // has held still for as long as the word search takes to follow it
  localparam int QUIET = 8;

  logic [CHUNK_W:0] limit_last;
  logic [      3:0] limit_quiet;
  logic             starved;

  always_ff @(posedge clk) begin
    limit_last <= limit;
    if (!rst_n || limit != limit_last) begin
      limit_quiet <= '0;
    end else if (limit_quiet != 4'(QUIET)) begin
      limit_quiet <= limit_quiet + 1'b1;
    end
  end

  assign starved = ready && !alloc_valid && region_free_count != '0 &&
      limit_quiet == 4'(QUIET);

  a_offer_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid |-> 32'(alloc_chunk) < TOTAL && !taken[alloc_chunk[CHUNK_BITS-1:0]])
  else $error("chunk %0d offered while taken", alloc_chunk);

  a_held_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready |-> check_holds == (taken[check_chunk] ? 2'd0 : 2'd1))
  else $error("chunk %0d held %0d times, taken %0b", check_chunk, check_holds, taken[check_chunk]);

  a_freed_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready |-> freed_holds == (taken[freed_chunk] ? 2'd0 : 2'd1))
  else $error("freed chunk %0d held %0d times", freed_chunk, freed_holds);

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready |-> free_count == (CHUNK_W + 1)'(TOTAL) - used)
  else $error("free count %0d with %0d chunks taken", free_count, used);

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) starved |-> ##[1:PROGRESS_BOUND] !starved)
  else $error("no chunk offered for %0d cycles while chunks are free", PROGRESS_BOUND);

endmodule

// A routed netlist has none of the internals that the checker reads
`ifndef ROUTED_hd_seg_chunks
bind hd_seg_chunks hd_seg_chunks_fv_chk #(
    .CHUNK_BITS(CHUNK_BITS)
) u_fv_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ready         (ready),
    .alloc_valid   (alloc_valid),
    .alloc_chunk   (alloc_chunk),
    .alloc_take    (alloc_take),
    .free_valid    (free_valid),
    .free_ready    (free_ready),
    .free_chunk    (free_chunk),
    .free_count    (free_count),
    .limit         (limit),
    .region_free_count(region_free_count),
    .ram_write     (ram_write),
    .ram_write_word(ram_write_word),
    .ram_write_data(ram_write_data),
    .op_valid      (op_valid),
    .op_checkout   (op_checkout),
    .op_word       (op_word),
    .old_data      (old_data),
    .new_data      (new_data),
    .cache_valid   (cache_valid),
    .cache_word    (cache_word),
    .cache_bits    (cache_bits)
);
`endif
