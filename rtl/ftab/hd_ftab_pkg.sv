// =============================================================================
// hd_ftab_pkg.sv: flow table formats and conversions
// =============================================================================

package hd_ftab_pkg;
  import hd_pkg::*;

  // ---------------------------------------------------------------------------
  // Half-open entry
  // ---------------------------------------------------------------------------

  typedef struct packed {
    hd_dir_flags_t      flags;
    logic [7:0]         tcp_flags;
    logic [SEQ_W-1:0]   isn;
    logic [15:0]        next_offset;
    logic [SEQ_W-1:0]   window_edge;
    logic [3:0]         wscale;
    logic [STATE_W-1:0] astate;
    logic [7:0]         packets;
    logic [15:0]        bytes;
  } ftab_half_dir_t;

  // rank orders the ways of a set by last write, 3 being the oldest
  typedef struct packed {
    logic              valid;
    logic [1:0]        rank;
    logic [4:0]        spare;
    hd_key_t           key;
    logic [TIME_W-1:0] created;
    logic [31:0]       idle;
    hd_flow_state_e    state;
    hd_verdict_e       verdict;
    logic              untracked;
    logic              reread_done;
    ftab_half_dir_t    dir1;
    ftab_half_dir_t    dir0;
  } ftab_half_entry_t;

  localparam int HALF_ENTRY_W = $bits(ftab_half_entry_t);

  // Half-open table operations
  typedef enum logic [1:0] {
    HALF_LOOKUP = 2'd0,
    HALF_WRITE  = 2'd1,
    HALF_DELETE = 2'd2,
    HALF_CLEAR  = 2'd3
  } ftab_half_op_e;

  // Requesters of the half-open table
  typedef enum logic [1:0] {
    HREQ_LOOKUP = 2'd0,
    HREQ_WBACK  = 2'd1,
    HREQ_DLV    = 2'd2,
    HREQ_CLEAR  = 2'd3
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
  // Memory tags of the table port
  // ---------------------------------------------------------------------------

  // A lookup holds its index from acceptance to delivery, and each candidate
  // read holds a context tag from issue until its last line is stored
  localparam int LOOKUPS = 128;
  localparam int LOOKUP_W = $clog2(LOOKUPS);
  localparam int CANDIDATES = 4;
  localparam int CANDIDATE_W = $clog2(CANDIDATES);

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

  function automatic logic [7:0] saturate8(logic [31:0] value);
    return (value > 32'd255) ? 8'hFF : value[7:0];
  endfunction

  function automatic logic [15:0] saturate16(logic [39:0] value);
    return (value > 40'd65535) ? 16'hFFFF : value[15:0];
  endfunction

  function automatic ftab_half_dir_t half_dir_of(hd_dir_state_t state);
    ftab_half_dir_t result;
    result.flags       = state.flags;
    result.tcp_flags   = state.tcp_flags;
    result.isn         = state.isn;
    result.next_offset = 16'(state.next_seq - state.isn);
    result.window_edge = 32'(state.window);
    result.wscale      = state.wscale;
    result.astate      = state.astate;
    result.packets     = saturate8(state.packets);
    result.bytes       = saturate16(40'(dir_bytes(state)));
    return result;
  endfunction

  // The idle time is the low 32 bits of last_time - created, taking the
  // stored last time at the end of its 1,024 ns unit
  function automatic ftab_half_entry_t half_entry_of(hd_record_t record);
    ftab_half_entry_t result;
    result.valid = 1'b1;
    result.rank = 2'd0;
    result.spare = '0;
    result.key = record.key_line.key;
    result.created = record.key_line.created;
    result.idle        = 32'({record.state_line.last_time, {LAST_TIME_SHIFT{1'b1}}}) -
        record.key_line.created[31:0];
    result.state = record.state_line.state;
    result.verdict = record.state_line.verdict;
    result.untracked = record.state_line.flags.untracked;
    result.reread_done = record.state_line.flags.reread_done;
    result.dir1 = half_dir_of(record.state_line.dir1);
    result.dir0 = half_dir_of(record.state_line.dir0);
    return result;
  endfunction

  function automatic hd_dir_state_t dir_state_of(ftab_half_dir_t half, logic [SEQ_W-1:0] next_seq);
    hd_dir_state_t result;
    result           = '0;
    result.flags     = half.flags;
    result.tcp_flags = half.tcp_flags;
    result.packets   = 32'(half.packets);
    result.wscale    = half.wscale;
    result.window    = half.window_edge[15:0];
    result.astate    = half.astate;
    result.wrap      = '0;
    result.isn       = half.isn;
    result.next_seq  = next_seq;
    return result;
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
