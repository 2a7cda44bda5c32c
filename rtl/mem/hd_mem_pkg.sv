// =============================================================================
// hd_mem_pkg.sv: sizes and types of the memory master
// =============================================================================

/* verilator lint_off UNUSEDPARAM */
package hd_mem_pkg;
  import hd_pkg::*;

  // ---------------------------------------------------------------------------
  // Clients
  // ---------------------------------------------------------------------------

  localparam int CLIENTS = 5;
  localparam int CLIENT_W = 3;
  localparam int CLIENT_CODES = 1 << CLIENT_W;

  typedef enum logic [CLIENT_W-1:0] {
    CLIENT_CTX   = 3'd0,
    CLIENT_TABLE = 3'd1,
    CLIENT_WB    = 3'd2,
    CLIENT_SEG   = 3'd3,
    CLIENT_TIMER = 3'd4
  } hd_mem_client_e;

  // Context traffic is served ahead of the segment store and the timer
  localparam logic [CLIENTS-1:0] CLIENT_URGENT = 5'b00111;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  // Write queue: 13.3 GB/s of 64 B lines for 400 ns is 83 lines in flight
  localparam int ENTRIES = 128;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int TICKETS = 128;
  localparam int TICKET_W = $clog2(TICKETS);
  localparam int POISON_ENTRIES = 16;
  localparam int POISON_W = $clog2(POISON_ENTRIES);

  // Read slots: two pools of 64, one per AXI source group, four lines each
  localparam int POOLS = 2;
  localparam int POOL_SLOTS = 64;
  localparam int POOL_SLOT_W = $clog2(POOL_SLOTS);
  localparam int READ_SLOTS = POOLS * POOL_SLOTS;
  localparam int READ_SLOT_W = $clog2(READ_SLOTS);
  localparam int MAX_LINES = 4;
  localparam int LINE_INDEX_W = $clog2(MAX_LINES);
  localparam int BUFFER_LINES = READ_SLOTS * MAX_LINES;

  // One pin per read slot at most, so a count up to READ_SLOTS
  localparam int PIN_W = $clog2(READ_SLOTS + 1);

  // Response staging per client
  localparam int READ_RSP_DEPTH = 6;
  localparam int READ_CREDIT_W = $clog2(READ_RSP_DEPTH + 1);
  localparam int WRITE_RSP_DEPTH = 4;
  localparam int WRITE_CREDIT_W = $clog2(WRITE_RSP_DEPTH + 1);

  // Writes in the accept pipeline that a space check can't see yet
  localparam int WRITE_SLACK = 4;

  // Grants to context traffic in a row while the others wait
  localparam int SHARE_PERIOD = 8;

  localparam int BLOCK_W = HBM_LINE_ADDR_W - LINE_INDEX_W;
  localparam int LINE_RAM_W = LINE_W + LINE_BYTES;
  localparam int ERROR_COUNT_W = 8;
  localparam int OUTSTANDING_W = $clog2(READ_SLOTS + 1);

  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_LINE = 3'd6;

  // ---------------------------------------------------------------------------
  // Write queue entry states
  // ---------------------------------------------------------------------------

  // DIRTY is in flight with newer data merged since its issue. CLEAN is
  // written and held only while reads are pinned to it. HELD failed with the
  // poisoned table full and stands in for a table entry until rewritten.
  typedef enum logic [2:0] {
    ENTRY_FREE   = 3'd0,
    ENTRY_WAIT   = 3'd1,
    ENTRY_FLIGHT = 3'd2,
    ENTRY_DIRTY  = 3'd3,
    ENTRY_CLEAN  = 3'd4,
    ENTRY_HELD   = 3'd5
  } hd_mem_entry_e;

  // ---------------------------------------------------------------------------
  // Records between the stages
  // ---------------------------------------------------------------------------

  typedef struct packed {
    hd_mem_client_e             client;
    logic [TAG_W-1:0]           tag;
    logic [HBM_LINE_ADDR_W-1:0] line;
    logic [LINE_BYTES-1:0]      strobe;
    logic [LINE_W-1:0]          data;
  } hd_mem_write_t;

  typedef struct packed {
    hd_mem_client_e             client;
    logic [TAG_W-1:0]           tag;
    logic [HBM_LINE_ADDR_W-1:0] line;
    logic [1:0]                 lines_minus_one;
    logic [READ_SLOT_W-1:0]     slot;
  } hd_mem_read_t;

  // Outcome of the queue compare of one read
  typedef struct packed {
    hd_mem_client_e                    client;
    logic [TAG_W-1:0]                  tag;
    logic [READ_SLOT_W-1:0]            slot;
    logic [HBM_LINE_ADDR_W-1:0]        line;
    logic [1:0]                        lines_minus_one;
    logic [MAX_LINES-1:0]              hit;
    logic [MAX_LINES-1:0][ENTRY_W-1:0] entry;
    logic                              poisoned;
    logic                              need_hbm;
  } hd_mem_lookup_t;

  typedef struct packed {
    hd_mem_src_e                source;
    logic [READ_SLOT_W-1:0]     slot;
    logic [HBM_LINE_ADDR_W-1:0] line;
    logic [1:0]                 lines_minus_one;
  } hd_mem_ar_t;

  typedef struct packed {
    logic [HBM_ID_W-1:0]   id;
    logic [HBM_ADDR_W-1:0] address;
  } hd_mem_aw_t;

  typedef struct packed {
    logic [LINE_W-1:0]     data;
    logic [LINE_BYTES-1:0] strobe;
  } hd_mem_w_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  // Read pools: context traffic in pool 0, table, segment and timer in pool 1
  function automatic logic pool_of(hd_mem_client_e client);
    return !(client == CLIENT_CTX || client == CLIENT_WB);
  endfunction

  function automatic hd_mem_src_e source_of(hd_mem_client_e client);
    case (client)
      CLIENT_TABLE: return MSRC_TABLE;
      CLIENT_SEG:   return MSRC_SEGMENT;
      CLIENT_TIMER: return MSRC_TIMER;
      default:      return MSRC_CONTEXT;
    endcase
  endfunction

  // A read is the lines first .. first + lines_minus_one. The compare works on
  // 4-line blocks, so a line is one equality against the first block or the
  // next one, and a 2-bit subtract gives its index in the read.
  function automatic logic [LINE_INDEX_W-1:0] line_offset(logic [LINE_INDEX_W-1:0] line_low,
                                                          logic [LINE_INDEX_W-1:0] first_low);
    return line_low - first_low;
  endfunction

  function automatic logic line_in_read(
      logic [HBM_LINE_ADDR_W-1:0] line, logic [HBM_LINE_ADDR_W-1:0] first,
      logic [BLOCK_W-1:0] next_block, logic [1:0] lines_minus_one);
    logic same_block;
    if (line[LINE_INDEX_W-1:0] >= first[LINE_INDEX_W-1:0]) begin
      same_block = line[HBM_LINE_ADDR_W-1:LINE_INDEX_W] == first[HBM_LINE_ADDR_W-1:LINE_INDEX_W];
    end else begin
      same_block = line[HBM_LINE_ADDR_W-1:LINE_INDEX_W] == next_block;
    end
    return same_block && (line_offset(
        line[LINE_INDEX_W-1:0], first[LINE_INDEX_W-1:0]
    ) <= lines_minus_one);
  endfunction

  // The same test from the side of the line: prev_block is the line's block
  // minus one, so no per-read sum is stored
  function automatic logic read_covers(
      logic [HBM_LINE_ADDR_W-1:0] line, logic [BLOCK_W-1:0] prev_block,
      logic [HBM_LINE_ADDR_W-1:0] first, logic [1:0] lines_minus_one);
    logic same_block;
    if (line[LINE_INDEX_W-1:0] >= first[LINE_INDEX_W-1:0]) begin
      same_block = line[HBM_LINE_ADDR_W-1:LINE_INDEX_W] == first[HBM_LINE_ADDR_W-1:LINE_INDEX_W];
    end else begin
      same_block = prev_block == first[HBM_LINE_ADDR_W-1:LINE_INDEX_W];
    end
    return same_block && (line_offset(
        line[LINE_INDEX_W-1:0], first[LINE_INDEX_W-1:0]
    ) <= lines_minus_one);
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
