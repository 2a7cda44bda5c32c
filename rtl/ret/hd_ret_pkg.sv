// =============================================================================
// hd_ret_pkg.sv: retained store jobs and helpers
// =============================================================================

// A build that leaves out some of the store's modules leaves sizes unused
/* verilator lint_off UNUSEDPARAM */
package hd_ret_pkg;
  import hd_pkg::*;

  localparam int NEW_PAGES = 5;
  localparam int NEW_PAGE_W = $clog2(NEW_PAGES + 1);
  localparam int PAGE_SLOT_W = $clog2(NEW_PAGES);
  localparam int PAGE_SLOTS = 1 << PAGE_SLOT_W;
  localparam int PAGE_INDEX_W = SEQ_W - RET_PAGE_SHIFT;
  localparam int LINE_NUMBER_W = SEQ_W - $clog2(LINE_BYTES);
  localparam int LINES_PER_PAGE = RET_PAGE_BYTES / LINE_BYTES;
  localparam int ENTRY_W = 32;
  localparam int ENTRIES_PER_LINE = LINE_BYTES / (ENTRY_W / 8);
  localparam int PAGE_LINE_SHIFT = $clog2(LINES_PER_PAGE);
  localparam int TABLE_LINE_SHIFT = $clog2(RET_ENTRIES / ENTRIES_PER_LINE);

  localparam int READERS = 4;
  localparam int READER_W = $clog2(READERS);
  localparam int READER_RING = 32 / READERS;
  localparam int ENTRY_VALID = 31;

  // An append after the decision: the pages it took and where they go
  typedef struct packed {
    logic [ENGINE_W-1:0]                   engine;
    hd_ret_req_t                           req;
    logic [RET_PAGE_W-1:0]                 retainer;
    logic [NEW_PAGE_W-1:0]                 new_count;
    logic [PAGE_INDEX_W-1:0]               new_first;
    logic [PAGE_SLOTS-1:0][RET_PAGE_W-1:0] new_pages;
    hd_ret_rsp_t                           rsp;
  } ret_write_job_t;

  typedef struct packed {
    logic [ENGINE_W-1:0] engine;
    logic                aged;
    hd_ret_req_t         req;
    hd_ret_age_t         age;
  } ret_read_job_t;

  typedef struct packed {
    logic [ENGINE_W-1:0] engine;
    hd_ret_rsp_t         rsp;
  } ret_response_t;

  // The page offset is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PAGE_INDEX_W-1:0] page_of(logic [SEQ_W-1:0] seq);
    return seq[SEQ_W-1:RET_PAGE_SHIFT];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
/* verilator lint_on UNUSEDPARAM */
