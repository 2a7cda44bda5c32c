// =============================================================================
// hd_ret_pool.sv: page and retainer allocators with their pools
// =============================================================================

module hd_ret_pool
  import hd_pkg::*;
  import hd_ret_pkg::*;
#(
    parameter  int PAGE_BITS    = RET_PAGE_BITS,
    parameter  int POOL         = 16,
    localparam int POOL_COUNT_W = $clog2(POOL + 1)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    clear,
    input  logic [     PAGE_BITS:0]                 limit,
    output logic                                    ready,
    // Page pool
    output logic [POOL_COUNT_W-1:0]                 pool_count,
    input  logic [  NEW_PAGE_W-1:0]                 pool_take,
    output logic [  PAGE_SLOTS-1:0][RET_PAGE_W-1:0] pool_out,
    output logic                                    page_spare,
    // Retainer pool
    output logic                                    retainer_valid,
    input  logic                                    retainer_take,
    output logic [   PAGE_BITS-1:0]                 retainer_next,
    output logic                                    retainer_spare,
    // Frees
    input  logic                                    free_valid,
    output logic                                    free_ready,
    input  logic                                    free_retainer,
    input  logic [  RET_PAGE_W-1:0]                 free_index
);

  localparam int POOL_W = $clog2(POOL);
  localparam int RETAINER_DEPTH = 16;
  localparam int RETAINER_COUNT_W = $clog2(RETAINER_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Allocators
  // ---------------------------------------------------------------------------

  logic                  pages_ready;
  logic                  page_alloc_valid;
  logic [ PAGE_BITS-1:0] page_alloc_index;
  logic                  page_alloc_take;
  logic                  page_free_valid;
  logic                  page_free_ready;
  logic [   PAGE_BITS:0] pages_free;
  logic [   PAGE_BITS:0] retainers_free;
  logic                  retainers_ready;
  logic                  retainer_alloc_valid;
  logic [ PAGE_BITS-1:0] retainer_alloc_index;
  logic                  retainer_alloc_take;
  logic                  retainer_free_valid;
  logic                  retainer_free_ready;

  // Frees pass a register slice, because the readers' free handshake would
  // otherwise run through the word RAM's read enable of both allocators
  logic                  slice_valid;
  logic                  slice_ready;
  logic                  slice_retainer;
  logic [RET_PAGE_W-1:0] slice_index;

  hd_reg_slice #(
      .WIDTH(1 + RET_PAGE_W)
  ) u_free_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_valid),
      .in_ready (free_ready),
      .in_data  ({free_retainer, free_index}),
      .out_valid(slice_valid),
      .out_ready(slice_ready),
      .out_data ({slice_retainer, slice_index})
  );

  hd_ret_alloc #(
      .INDEX_BITS(PAGE_BITS)
  ) u_pages (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .limit      (limit),
      .ready      (pages_ready),
      .alloc_valid(page_alloc_valid),
      .alloc_index(page_alloc_index),
      .alloc_take (page_alloc_take),
      .free_valid (page_free_valid),
      .free_ready (page_free_ready),
      .free_index (slice_index[PAGE_BITS-1:0]),
      .free_count (pages_free)
  );

  hd_ret_alloc #(
      .INDEX_BITS(PAGE_BITS)
  ) u_retainers (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .limit      (limit),
      .ready      (retainers_ready),
      .alloc_valid(retainer_alloc_valid),
      .alloc_index(retainer_alloc_index),
      .alloc_take (retainer_alloc_take),
      .free_valid (retainer_free_valid),
      .free_ready (retainer_free_ready),
      .free_index (slice_index[PAGE_BITS-1:0]),
      .free_count (retainers_free)
  );

  // ---------------------------------------------------------------------------
  // Recycling
  // ---------------------------------------------------------------------------

  // A freed index goes straight back to its pool when the pool has room, and
  // to the bitmap only when it is full. Frees scatter single bits over many
  // words, and collecting them one checkout at a time falls behind appends
  // that each open a span.
  logic page_recycle;
  logic retainer_recycle;
  logic retainer_room;

  assign page_recycle = slice_valid && !slice_retainer && pages_ready && !clear &&
      (pool_count < POOL_COUNT_W'(POOL));
  assign retainer_recycle = slice_valid && slice_retainer && retainers_ready && !clear &&
      retainer_room;

  assign page_free_valid = slice_valid && !slice_retainer && !page_recycle;
  assign retainer_free_valid = slice_valid && slice_retainer && !retainer_recycle;
  assign slice_ready = slice_retainer ? (retainer_recycle || retainer_free_ready) :
      (page_recycle || page_free_ready);

  // Page pool, so one append can take up to five pages in a cycle
  logic [      POOL-1:0][RET_PAGE_W-1:0] pool;
  logic [    POOL_W-1:0]                 pool_head;
  logic                                  pool_push;
  logic [RET_PAGE_W-1:0]                 pool_in;

  assign page_alloc_take = pages_ready && !clear && (pool_count < POOL_COUNT_W'(POOL)) &&
      !page_recycle;
  assign pool_push = page_recycle || (page_alloc_take && page_alloc_valid);
  assign pool_in = RET_PAGE_W'(page_recycle ? slice_index[PAGE_BITS-1:0] : page_alloc_index);

  always_comb begin
    for (int index = 0; index < PAGE_SLOTS; index++) begin
      pool_out[index] = pool[pool_head+POOL_W'(index)];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pool_head  <= '0;
      pool_count <= '0;
    end else begin
      pool_head  <= pool_head + POOL_W'(pool_take);
      pool_count <= pool_count + POOL_COUNT_W'(pool_push) - POOL_COUNT_W'(pool_take);
    end
  end

  always_ff @(posedge clk) begin
    if (pool_push) begin
      pool[pool_head+POOL_W'(pool_count)] <= pool_in;
    end
  end

  // Retainer pool, deep enough for a burst of appends that each open a span
  // while the allocator checks out its next word
  logic [RETAINER_COUNT_W-1:0] retainer_count;
  logic                        retainer_push;
  logic [       PAGE_BITS-1:0] retainer_in;

  assign retainer_alloc_take = retainer_alloc_valid && retainer_room && !clear && !retainer_recycle;
  assign retainer_push = retainer_recycle || retainer_alloc_take;
  assign retainer_in = retainer_recycle ? slice_index[PAGE_BITS-1:0] : retainer_alloc_index;

  hd_fifo #(
      .WIDTH(PAGE_BITS),
      .DEPTH(RETAINER_DEPTH)
  ) u_retainer_pool (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .in_valid (retainer_push),
      .in_ready (retainer_room),
      .in_data  (retainer_in),
      .out_valid(retainer_valid),
      .out_ready(retainer_take),
      .out_data (retainer_next),
      .count    (retainer_count)
  );

  // Requests wait for the sweep and for a full pool, so FULL is never
  // answered while the pool is still filling after reset
  logic primed;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      primed <= 1'b0;
    end else if (pages_ready && (pool_count == POOL_COUNT_W'(POOL) || pages_free == '0) &&
                 retainers_ready && (retainer_count == RETAINER_COUNT_W'(RETAINER_DEPTH) || retainers_free == '0)) begin
      primed <= 1'b1;
    end
  end

  assign ready = pages_ready && retainers_ready && primed;

  // Free indices still in the bitmaps, so a short pool is refilled
  assign page_spare = pages_free != '0;
  assign retainer_spare = retainers_free != '0;

endmodule
