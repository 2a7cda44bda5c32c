// =============================================================================
// hd_pbuf_wq.sv: frame store write queue with two issues per cycle
// =============================================================================

// Reads take their banks first, and a beat waits here while its bank is read.
// Each cycle the oldest beat whose bank is free is written, and with it the
// oldest other beat on another free bank. Beats may pass a beat whose bank is
// read, so a run of reads on one bank can't hold the queue and ingress. Every
// beat has its own place in the store, so the order of the writes doesn't
// matter, and a read of a beat still queued is refused by the caller through
// the query outputs. Each beat's bank, and which queued beats share it, are
// kept from the push. Whether a beat's bank is read in the next cycle is
// also registered, from the reads accepted in this one, so the choice starts
// from flops and is a few AND-OR levels deep.
module hd_pbuf_wq
  import hd_pkg::*;
  import hd_pbuf_pkg::*;
#(
    parameter  int DEPTH       = 8,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1),
    localparam int QUERIES     = 2,
    localparam int ISSUES      = 2
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      push,
    input  pbuf_write_t                               push_entry,
    output logic                                      room,
    input  logic        [    QUERIES-1:0]             read_take,
    input  logic        [    QUERIES-1:0][BANK_W-1:0] read_take_bank,
    output logic        [     ISSUES-1:0]             issue_valid,
    output logic        [     ISSUES-1:0][BANK_W-1:0] issue_bank,
    output logic        [      BANKS-1:0]             bank_write,
    output logic        [      BANKS-1:0]             bank_write_first,
    output logic        [      BANKS-1:0][ ROW_W-1:0] bank_write_row,
    output logic        [     ISSUES-1:0][DATA_W-1:0] issue_data,
    input  logic        [    QUERIES-1:0][PAGE_W-1:0] query_page,
    input  logic        [    QUERIES-1:0][BEAT_W-1:0] query_beat,
    output logic        [    QUERIES-1:0]             query_hit,
    output logic        [COUNT_WIDTH-1:0]             count
);

  if (DEPTH < 2) begin : g_bad_depth
    $error("hd_pbuf_wq: DEPTH must be at least 2");
  end

  pbuf_write_t                               entry          [DEPTH];
  logic        [      DEPTH-1:0]             occupied;
  // older[slot][other]: the beat in other was queued before the one in slot
  logic        [      DEPTH-1:0][ DEPTH-1:0] older;
  logic        [      DEPTH-1:0][BANK_W-1:0] bank;
  logic        [      DEPTH-1:0][ BANKS-1:0] bank_hot;
  // bank_read[slot]: the beat's bank is read in this cycle
  logic        [      DEPTH-1:0]             bank_read;
  logic        [      DEPTH-1:0]             bank_read_next;
  // same_bank[slot][other]: the two beats go to one bank
  logic        [      DEPTH-1:0][ DEPTH-1:0] same_bank;
  logic        [     BANK_W-1:0]             push_bank;
  logic        [      DEPTH-1:0]             writable;
  logic        [      DEPTH-1:0]             first;
  logic        [      DEPTH-1:0]             second;
  logic        [      DEPTH-1:0]             leaving;
  logic        [      DEPTH-1:0]             place;
  logic        [COUNT_WIDTH-1:0]             count_next;
  logic        [COUNT_WIDTH-1:0]             issued;

  // -----------------------------------------------------------------------------
  // Issue
  // -----------------------------------------------------------------------------
  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_pick
    assign writable[slot] = occupied[slot] && !bank_read[slot];
    assign first[slot]    = writable[slot] && !(|(writable & older[slot]));
  end

  // The second pick is found for every slot that could be first, beside the
  // first pick, and then chosen by it
  logic [DEPTH-1:0][DEPTH-1:0] other_given;
  logic [DEPTH-1:0][DEPTH-1:0] second_given;

  for (genvar given = 0; given < DEPTH; given++) begin : g_given
    for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
      if (slot == given) begin : g_self
        assign other_given[given][slot] = 1'b0;
      end else begin : g_peer
        assign other_given[given][slot] = writable[slot] && !same_bank[slot][given];
      end
      assign second_given[given][slot] = other_given[given][slot] &&
          !(|(other_given[given] & older[slot]));
    end
  end

  always_comb begin
    second = '0;
    for (int given = 0; given < DEPTH; given++) begin
      second |= first[given] ? second_given[given] : '0;
    end
  end

  always_comb begin
    issue_bank = '0;
    issue_data = '0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (first[slot]) begin
        issue_bank[0] = bank[slot];
        issue_data[0] = entry[slot].data;
      end
      if (second[slot]) begin
        issue_bank[1] = bank[slot];
        issue_data[1] = entry[slot].data;
      end
    end
  end

  // Each bank's enable and row come straight from the picks, apart from the
  // wide data select, so the bank pins do not wait for it
  always_comb begin
    bank_write       = '0;
    bank_write_first = '0;
    bank_write_row   = '0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      bank_write |= leaving[slot] ? bank_hot[slot] : '0;
      bank_write_first |= first[slot] ? bank_hot[slot] : '0;
      for (int bank_index = 0; bank_index < BANKS; bank_index++) begin
        if (leaving[slot] && bank_hot[slot][bank_index]) begin
          bank_write_row[bank_index] |= row_of(entry[slot].page[PAGE_W-1:BANK_W], entry[slot].beat);
        end
      end
    end
  end

  assign issue_valid[0] = |first;
  assign issue_valid[1] = |second;
  assign leaving = first | second;
  assign issued = COUNT_WIDTH'(issue_valid[0]) + COUNT_WIDTH'(issue_valid[1]);
  assign count_next = count + COUNT_WIDTH'(push) - issued;

  // -----------------------------------------------------------------------------
  // Placement and age
  // -----------------------------------------------------------------------------
  // A push takes the lowest empty place; room keeps one free whenever it's set
  always_comb begin
    place = '0;
    for (int slot = DEPTH - 1; slot >= 0; slot--) begin
      if (!occupied[slot]) begin
        place = '0;
        place[slot] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count    <= '0;
      occupied <= '0;
      room     <= 1'b1;
    end else begin
      count    <= count_next;
      room     <= count_next != COUNT_WIDTH'(DEPTH);
      occupied <= (occupied & ~leaving) | (push ? place : '0);
    end
  end

  assign push_bank = bank_of(push_entry.page[BANK_W-1:0], push_entry.beat);

  // A read accepted now takes its bank in the next cycle
  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      bank_read_next[slot] = 1'b0;
      for (int query = 0; query < QUERIES; query++) begin
        if (read_take[query] && read_take_bank[query] == ((push && place[slot]) ? push_bank :
                                                          bank[slot])) begin
          bank_read_next[slot] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_read <= '0;
    end else begin
      bank_read <= bank_read_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (push && place[slot]) begin
        entry[slot]    <= push_entry;
        bank[slot]     <= push_bank;
        bank_hot[slot] <= BANKS'(1) << push_bank;
        older[slot]    <= occupied & ~leaving;
        for (int peer = 0; peer < DEPTH; peer++) begin
          same_bank[slot][peer] <= bank[peer] == push_bank;
        end
      end else if (push) begin
        older[slot]     <= older[slot] & ~place;
        same_bank[slot] <= (same_bank[slot] & ~place) | ((bank[slot] == push_bank) ? place : '0);
      end
    end
  end

  // -----------------------------------------------------------------------------
  // Read-after-write queries
  // -----------------------------------------------------------------------------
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
