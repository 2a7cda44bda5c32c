// =============================================================================
// hd_pbuf_pkg.sv: frame store banking and records
// =============================================================================

package hd_pbuf_pkg;
  import hd_pkg::*;

  // ---------------------------------------------------------------------------
  // Banking
  // ---------------------------------------------------------------------------

  // Beat k of page p sits in bank p[3:0] ^ k at row {k, p[10:4]}. The beats of
  // one page fall in four different banks, and the first beats of sixteen
  // consecutive pages in sixteen different banks.
  localparam int BANKS = 16;
  localparam int BANK_W = $clog2(BANKS);
  localparam int BANK_ROWS = PAGES * BEATS_PER_PAGE / BANKS;
  localparam int ROW_W = $clog2(BANK_ROWS);

  localparam int FREE_PORTS = 2;
  localparam int COUNT_W = PAGE_W + 1;

  localparam int PAGE_HIGH_W = PAGE_W - BANK_W;

  function automatic logic [BANK_W-1:0] bank_of(logic [BANK_W-1:0] page_low,
                                                logic [BEAT_W-1:0] beat);
    return page_low ^ BANK_W'(beat);
  endfunction

  function automatic logic [ROW_W-1:0] row_of(logic [PAGE_HIGH_W-1:0] page_high,
                                              logic [BEAT_W-1:0] beat);
    return {beat, page_high};
  endfunction

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------

  // Chain entry of a page: the next page, or the end of its frame
  typedef struct packed {
    logic              last;
    logic [PAGE_W-1:0] next;
  } pbuf_link_t;

  // A beat waiting for its bank
  typedef struct packed {
    logic [PAGE_W-1:0] page;
    logic [BEAT_W-1:0] beat;
    logic [DATA_W-1:0] data;
  } pbuf_write_t;

endpackage
