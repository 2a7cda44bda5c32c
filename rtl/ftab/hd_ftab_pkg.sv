// =============================================================================
// hd_ftab_pkg.sv: flow table formats and conversions
// =============================================================================

package hd_ftab_pkg;
  import hd_pkg::*;

  // ---------------------------------------------------------------------------
  // Half-open entry
  // ---------------------------------------------------------------------------

  // An entry is a whole record. The timer field of its key line, which only
  // a record in HBM uses, holds the way's rank and its retry mark here.
  typedef hd_record_t ftab_half_entry_t;

  localparam int HALF_ENTRY_W = $bits(ftab_half_entry_t);

  // rank orders the ways of a set by last write, 3 being the oldest, and
  // queued marks a way that waits in the retry queue
  localparam int HALF_RANK_W = 2;
  localparam int HALF_QUEUED_BIT = HALF_RANK_W;

  // Half-open table operations. A take reads one way for a retry and clears
  // its retry mark.
  typedef enum logic [2:0] {
    HALF_LOOKUP = 3'd0,
    HALF_WRITE  = 3'd1,
    HALF_DELETE = 3'd2,
    HALF_CLEAR  = 3'd3,
    HALF_TAKE   = 3'd4
  } ftab_half_op_e;

  // Requesters of the half-open table
  typedef enum logic [2:0] {
    HREQ_LOOKUP = 3'd0,
    HREQ_WBACK  = 3'd1,
    HREQ_DLV    = 3'd2,
    HREQ_CLEAR  = 3'd3,
    HREQ_RETRY  = 3'd4
  } ftab_half_req_e;

  // ---------------------------------------------------------------------------
  // Delivery tokens
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    TOKEN_FRESH = 2'd0,
    TOKEN_HALF  = 2'd1,
    TOKEN_NONE  = 2'd2,
    TOKEN_HBM   = 2'd3
  } ftab_token_e;

  // ---------------------------------------------------------------------------
  // Candidate reads
  // ---------------------------------------------------------------------------

  // A lookup reads both lines of each candidate. A memory error fails every
  // line of its read, so the second pass of a failed lookup reads key lines
  // alone, and then the state line of the slot whose key matched.
  typedef enum logic [1:0] {
    READ_RECORD = 2'd0,
    READ_KEY    = 2'd1,
    READ_STATE  = 2'd2
  } ftab_read_e;

  // ---------------------------------------------------------------------------
  // Memory tags of the table port
  // ---------------------------------------------------------------------------

  // A lookup holds its index from acceptance to delivery, and each candidate
  // read holds a context tag from issue until its last line is stored
  localparam int LOOKUPS = 128;
  localparam int LOOKUP_W = $clog2(LOOKUPS);
  localparam int CANDIDATES = 4;
  localparam int CANDIDATE_W = $clog2(CANDIDATES);

  // Lookups of locked buckets set aside at admission
  localparam int ASIDE_PLACES = 4;
  localparam int ASIDE_W = $clog2(ASIDE_PLACES);

  localparam int TASK_TAGS = 8;
  localparam logic [1:0] TAG_GROUP_TASK = 2'd0;
  localparam logic [1:0] TAG_GROUP_WBACK = 2'd1;
  localparam logic [1:0] TAG_GROUP_REUSE = 2'd2;
  localparam logic [1:0] TAG_GROUP_MOVER = 2'd3;

  // Relocation: movers that run beside the write-back pipeline, each with
  // the locks of its own chain. A mover's index fills the low bits of its
  // tags and of its fingerprint read ID.
  localparam int MOVERS = 16;
  localparam int MOVER_W = 4;
  localparam int MOVER_LOCKS = 6;
  localparam int OP_FP_ID_W = MOVER_W + 1;

  // Key lines are built without bytes 0 and 1, the timer field, which the
  // table port fills with the wheel's stamp
  localparam logic [LINE_BYTES-1:0] KEY_LINE_STROBE = ~LINE_BYTES'(3);

  // ---------------------------------------------------------------------------
  // Conversions
  // ---------------------------------------------------------------------------

  // Each conversion takes some fields of a wider record
  /* verilator lint_off UNUSEDSIGNAL */

  // A record as the half-open table keeps it: valid, newest, no retry mark
  function automatic ftab_half_entry_t half_entry_of(hd_record_t record);
    ftab_half_entry_t result;
    result                                = record;
    result.key_line.flags[KEY_LINE_VALID] = 1'b1;
    result.key_line.timer_valid           = 1'b0;
    result.key_line.timer_spare           = '0;
    result.key_line.timer_tick            = '0;
    return result;
  endfunction

  // A record taken from the half-open table, its timer field cleared
  function automatic hd_record_t record_of_half(ftab_half_entry_t entry);
    hd_record_t result;
    result                      = entry;
    result.key_line.timer_valid = 1'b0;
    result.key_line.timer_spare = '0;
    result.key_line.timer_tick  = '0;
    return result;
  endfunction

  // A handshake context may be replaced; a parked one waits for its insert
  function automatic logic half_parked(ftab_half_entry_t entry);
    return entry.state_line.flags.parked;
  endfunction

  // A fresh key line: valid, key, flow ID, hashes and creation time. The
  // buckets arrive masked to the table size.
  function automatic hd_key_line_t fresh_key_line(hd_ctx_req_t req);
    hd_key_line_t   line;
    hd_key_hashes_t hashes;
    hashes.spare               = '0;
    hashes.fp                  = req.fp;
    hashes.bucket1             = req.bucket1;
    hashes.bucket2             = req.bucket2;
    line                       = '0;
    line.flags[KEY_LINE_VALID] = 1'b1;
    line.hashes                = hashes;
    line.key                   = req.key;
    line.flow_id               = req.flow_id;
    line.created               = req.timestamp;
    return line;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
