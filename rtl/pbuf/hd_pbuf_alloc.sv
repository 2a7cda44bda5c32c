// =============================================================================
// hd_pbuf_alloc.sv: page allocator, frame free walker and page counts
// =============================================================================

// Pages come from a counter of never-used pages until it runs out, then from
// the free list, a RAM FIFO of freed pages. The next page to hand out waits in
// the head register, which reset fills with page 0 so ingress is ready in the
// first cycle after reset. A freed frame is walked through its own copy of
// the chain table at one page per cycle: the chain entry read in one cycle
// names the page freed in the next, and a frame's last page lets the walker
// start the next frame at once. A frame may be freed in the cycle after its
// last beat, while its last chain entries are still being written, so the
// walker takes an entry written in the cycle of its read, or waiting in the
// pending register, in place of the RAM's older one. The free list has room
// for every page, so a freed page is never refused.
module hd_pbuf_alloc
  import hd_pkg::*;
  import hd_pbuf_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Allocation
    input  logic                                    take,
    output logic                                    head_valid,
    output logic       [    PAGE_W-1:0]             head_page,
    // Chain table writes
    input  logic                                    link_write,
    input  logic       [    PAGE_W-1:0]             link_page,
    input  pbuf_link_t                              link_entry,
    input  logic                                    pending_valid,
    input  logic       [    PAGE_W-1:0]             pending_page,
    input  pbuf_link_t                              pending_entry,
    // Frame frees
    input  logic       [FREE_PORTS-1:0]             free_valid,
    input  logic       [FREE_PORTS-1:0][PAGE_W-1:0] free_handle,
    output logic       [FREE_PORTS-1:0]             free_ready,
    // Counts
    output logic                                    walk_valid,
    output logic       [    PAGE_W-1:0]             walk_page,
    output logic       [   COUNT_W-1:0]             pages_in_use,
    output logic       [   COUNT_W-1:0]             pages_free,
    output logic       [   COUNT_W-1:0]             pages_peak
);

  localparam int FREE_INDEX_W = $clog2(FREE_PORTS);
  localparam int LIST_COUNT_W = $clog2(PAGES + 1);

  // ---------------------------------------------------------------------------
  // Head page
  // ---------------------------------------------------------------------------

  logic [COUNT_W-1:0] fresh;
  logic               fresh_left;
  logic               source_valid;
  logic [ PAGE_W-1:0] source_page;
  logic               spare_valid;
  logic [ PAGE_W-1:0] spare_page;
  logic               fill;
  logic               head_load;
  logic               list_valid;
  logic               list_pop;
  logic [ PAGE_W-1:0] list_page;

  // A spare register behind the head takes the next page whenever it is
  // empty, so the list is popped from registers alone and not from take
  assign fresh_left = !fresh[PAGE_W];
  assign source_valid = fresh_left || list_valid;
  assign source_page = fresh_left ? fresh[PAGE_W-1:0] : list_page;
  assign fill = source_valid && !spare_valid;
  assign list_pop = fill && !fresh_left;
  assign head_load = !head_valid || take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid  <= 1'b1;
      head_page   <= '0;
      spare_valid <= 1'b0;
      fresh       <= COUNT_W'(1);
    end else begin
      if (head_load) begin
        head_valid  <= spare_valid || fill;
        head_page   <= spare_valid ? spare_page : source_page;
        spare_valid <= 1'b0;
      end else if (fill) begin
        spare_valid <= 1'b1;
      end
      if (fill && fresh_left) begin
        fresh <= fresh + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!head_load && fill) begin
      spare_page <= source_page;
    end
  end

  // ---------------------------------------------------------------------------
  // Free walker
  // ---------------------------------------------------------------------------

  logic                          walk_pending;
  logic                          chain_more;
  pbuf_link_t                    chain_read;
  pbuf_link_t                    chain_stored;
  logic                          forward_valid;
  pbuf_link_t                    forward_entry;
  logic       [  FREE_PORTS-1:0] free_grant;
  logic       [FREE_INDEX_W-1:0] free_index;
  logic                          free_any;
  logic                          start;

  assign chain_more = walk_pending && !chain_read.last;

  hd_arb_rr #(
      .N(FREE_PORTS)
  ) u_free_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (free_valid),
      .advance    (start),
      .grant      (free_grant),
      .grant_index(free_index),
      .grant_valid(free_any)
  );

  // Only the ready port sees the reset. A walk started in reset changes no
  // state that the reset sets.
  assign start = !chain_more && free_any;
  assign free_ready = (rst_n && start) ? free_grant : '0;
  assign walk_valid = chain_more || start;
  assign walk_page = chain_more ? chain_read.next : free_handle[free_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_pending <= 1'b0;
    end else begin
      walk_pending <= walk_valid;
    end
  end

  hd_ram_1r1w #(
      .WIDTH($bits(pbuf_link_t)),
      .DEPTH(PAGES)
  ) u_chain (
      .clk          (clk),
      .write_enable (link_write),
      .write_address(link_page),
      .write_data   (link_entry),
      .read_enable  (walk_valid),
      .read_address (walk_page),
      .read_data    (chain_stored)
  );

  // Entries in flight for the page read; the pending one is the newer
  always_ff @(posedge clk) begin
    forward_valid <= (link_write && link_page == walk_page) ||
        (pending_valid && pending_page == walk_page);
    forward_entry <= (pending_valid && pending_page == walk_page) ? pending_entry : link_entry;
  end

  assign chain_read = forward_valid ? forward_entry : chain_stored;

  // ---------------------------------------------------------------------------
  // Free list
  // ---------------------------------------------------------------------------

  // The free list never fills, and its count is read by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    list_room;
  logic [LIST_COUNT_W-1:0] list_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hd_fifo_ram #(
      .WIDTH(PAGE_W),
      .DEPTH(PAGES)
  ) u_list (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (walk_valid),
      .in_ready (list_room),
      .in_data  (walk_page),
      .out_valid(list_valid),
      .out_ready(list_pop),
      .out_data (list_page),
      .count    (list_count)
  );

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pages_in_use <= '0;
      pages_free   <= COUNT_W'(PAGES);
      pages_peak   <= '0;
    end else begin
      pages_in_use <= pages_in_use + COUNT_W'(take) - COUNT_W'(walk_valid);
      pages_free   <= pages_free - COUNT_W'(take) + COUNT_W'(walk_valid);
      if (pages_in_use > pages_peak) begin
        pages_peak <= pages_in_use;
      end
    end
  end

endmodule
