// =============================================================================
// hd_pbuf_wq.sv: frame store write queue with two issues per cycle
// =============================================================================

// Reads take their banks first, and a beat waits here while its bank is read.
// The two oldest beats are written in order, both in one cycle when their
// banks differ, so the queue drains after a conflict while ingress goes on at
// one beat per cycle. A read of a beat still queued is refused by the caller
// through the query outputs.
module hd_pbuf_wq
  import hd_pkg::*;
  import hd_pbuf_pkg::*;
#(
    parameter  int DEPTH         = 8,
    localparam int COUNT_WIDTH   = $clog2(DEPTH + 1),
    localparam int POINTER_WIDTH = $clog2(DEPTH),
    localparam int QUERIES       = 2,
    localparam int ISSUES        = 2
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      push,
    input  pbuf_write_t                               push_entry,
    output logic                                      room,
    input  logic        [      BANKS-1:0]             busy,
    output logic        [     ISSUES-1:0]             issue_valid,
    output logic        [     ISSUES-1:0][BANK_W-1:0] issue_bank,
    output logic        [     ISSUES-1:0][ ROW_W-1:0] issue_row,
    output logic        [     ISSUES-1:0][DATA_W-1:0] issue_data,
    input  logic        [    QUERIES-1:0][PAGE_W-1:0] query_page,
    input  logic        [    QUERIES-1:0][BEAT_W-1:0] query_beat,
    output logic        [    QUERIES-1:0]             query_hit,
    output logic        [COUNT_WIDTH-1:0]             count
);

  if (DEPTH != (1 << POINTER_WIDTH) || DEPTH < 2) begin : g_bad_depth
    $error("hd_pbuf_wq: DEPTH must be a power of two of at least 2");
  end

  pbuf_write_t                     entry      [DEPTH];
  logic        [        DEPTH-1:0] occupied;
  logic        [POINTER_WIDTH-1:0] head;
  logic        [POINTER_WIDTH-1:0] tail;
  logic        [POINTER_WIDTH-1:0] second;
  logic        [  COUNT_WIDTH-1:0] count_next;
  logic        [  COUNT_WIDTH-1:0] issued;
  logic        [        DEPTH-1:0] leaving;

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  assign second = head + 1'b1;

  always_comb begin
    issue_bank[0] = bank_of(entry[head].page[BANK_W-1:0], entry[head].beat);
    issue_row[0] = row_of(entry[head].page[PAGE_W-1:BANK_W], entry[head].beat);
    issue_data[0] = entry[head].data;
    issue_bank[1] = bank_of(entry[second].page[BANK_W-1:0], entry[second].beat);
    issue_row[1] = row_of(entry[second].page[PAGE_W-1:BANK_W], entry[second].beat);
    issue_data[1] = entry[second].data;
    issue_valid[0] = occupied[head] && !busy[issue_bank[0]];
    issue_valid[1] = issue_valid[0] && occupied[second] && !busy[issue_bank[1]] &&
        (issue_bank[1] != issue_bank[0]);
  end

  assign issued = COUNT_WIDTH'(issue_valid[0]) + COUNT_WIDTH'(issue_valid[1]);
  assign count_next = count + COUNT_WIDTH'(push) - issued;

  always_comb begin
    leaving = '0;
    leaving[head] = issue_valid[0];
    leaving[second] = issue_valid[1];
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head     <= '0;
      tail     <= '0;
      count    <= '0;
      occupied <= '0;
      room     <= 1'b1;
    end else begin
      head  <= head + POINTER_WIDTH'(issued);
      count <= count_next;
      room  <= count_next != COUNT_WIDTH'(DEPTH);
      if (push) begin
        tail <= tail + 1'b1;
      end
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (push && tail == POINTER_WIDTH'(slot)) begin
          occupied[slot] <= 1'b1;
        end else if (leaving[slot]) begin
          occupied[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry[tail] <= push_entry;
    end
  end

  // ---------------------------------------------------------------------------
  // Read-after-write queries
  // ---------------------------------------------------------------------------

  always_comb begin
    query_hit = '0;
    for (int query = 0; query < QUERIES; query++) begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (occupied[slot] && entry[slot].page == query_page[query] &&
            entry[slot].beat == query_beat[query]) begin
          query_hit[query] = 1'b1;
        end
      end
    end
  end

endmodule
