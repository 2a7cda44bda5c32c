// =============================================================================
// hd_pkg.sv: shared parameters, records and descriptor types
// =============================================================================

// Shared constants; each unit uses only some of them
/* verilator lint_off UNUSEDPARAM */
package hd_pkg;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int ENGINES = 20;
  localparam int CELLS = 16;
  localparam int DIR_ENTRIES = ENGINES * CELLS;
  localparam int REF_CAP = 16;
  localparam int TASKS_PER_CELL = 16;
  localparam int LANES = 2;
  localparam int CTX_TAGS = 64;

  localparam int PAGES = 2048;
  localparam int PAGE_BYTES = 256;
  localparam int BEAT_BYTES = 64;
  localparam int BEATS_PER_PAGE = PAGE_BYTES / BEAT_BYTES;
  localparam int INGRESS_RESERVE_PAGES = 1130;
  localparam int MAX_FRAME_BYTES = 9728;
  localparam int MIN_FRAME_BYTES = 60;
  localparam int MAX_HEADER_BYTES = 256;

  localparam int STATES = 4096;
  localparam int CLASSES = 32;
  localparam int PATTERNS = 512;
  localparam int OUTPUT_LIST_ENTRIES = 4096;

  localparam int BUCKET_BITS = 22;
  localparam int BUCKETS = 1 << BUCKET_BITS;
  localparam int TABLE_BUCKET_BITS_MIN = 10;
  localparam int SLOTS_PER_BUCKET = 2;
  localparam int SLOTS = BUCKETS * SLOTS_PER_BUCKET;
  localparam int RECORD_BYTES = 128;
  localparam int MAX_MOVES = 4;

  localparam int HALF_OPEN_WAYS = 4;
  localparam int HALF_OPEN_SETS = 8192;
  localparam int HALF_OPEN = HALF_OPEN_WAYS * HALF_OPEN_SETS;

  localparam int HOLDERS = 16384;
  localparam int HOLDER_RUNS = 8;
  localparam int CHUNKS = 262144;
  localparam int CHUNK_BYTES = 256;
  localparam int MAX_HELD_FRAMES = 64;
  localparam int MAX_HELD_BYTES = 1 << 20;
  localparam int READBACKS = 12;
  localparam int EVICTIONS = 12;

  localparam int WHEEL_TICKS = 4096;
  localparam int TIMER_BLOCK_W = 22;
  localparam int TIMER_BLOCK_ENTRIES = 7;
  // Two entries for each of the 8M slots, seven to a block
  localparam int TIMER_BLOCKS = 2_396_746;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int ENGINE_W = $clog2(ENGINES);
  localparam int CELL_W = $clog2(CELLS);
  localparam int REF_W = $clog2(REF_CAP + 1);
  localparam int GEN_W = 16;
  localparam int TAG_W = $clog2(CTX_TAGS);
  localparam int HANDLE_W = $clog2(PAGES);
  localparam int PAGE_W = $clog2(PAGES);
  localparam int BEAT_W = $clog2(BEATS_PER_PAGE);
  localparam int LEN_W = 14;
  localparam int STATE_W = $clog2(STATES);
  localparam int LOAD_W = 8;
  localparam int CLASS_W = $clog2(CLASSES);
  localparam int PATTERN_W = $clog2(PATTERNS);
  localparam int SLOT_W = BUCKET_BITS + 1;
  localparam int FP_W = 4;
  localparam int FLOW_ID_W = 32;
  localparam int KEY_BYTES = 41;
  localparam int KEY_W = KEY_BYTES * 8;
  localparam int HOLDER_W = $clog2(HOLDERS);
  localparam int TICK_W = $clog2(WHEEL_TICKS);
  localparam int TIME_W = 64;
  localparam int SEQ_W = 32;

  localparam int DATA_W = 512;
  localparam int KEEP_W = DATA_W / 8;
  localparam int LINE_W = 512;
  localparam int LINE_BYTES = LINE_W / 8;
  localparam int RECORD_W = 2 * LINE_W;
  localparam int HBM_ADDR_W = 40;
  localparam int HBM_ID_W = 8;
  localparam int HBM_LINE_ADDR_W = HBM_ADDR_W - 6;
  localparam int HOST_ADDR_W = 64;
  localparam int HOST_DATA_W = 128;
  localparam int HOST_ID_W = 4;
  localparam int CSR_ADDR_W = 12;
  localparam int CSR_DATA_W = 32;
  localparam int EVENT_W = 1024;
  localparam int RX_USER_W = 64;
  localparam int TX_USER_W = 65;
  localparam int TOEPLITZ_KEY_W = 384;
  localparam int FIELD_MASK_W = 5;

  // ---------------------------------------------------------------------------
  // Enumerations
  // ---------------------------------------------------------------------------

  // Error classes of the parser; each has an action bit and a counter
  typedef enum logic [3:0] {
    ERR_NONE      = 4'd0,
    ERR_RUNT      = 4'd1,
    ERR_TRUNCATED = 4'd2,
    ERR_LENGTH    = 4'd3,
    ERR_IP_CSUM   = 4'd4,
    ERR_L4_CSUM   = 4'd5,
    ERR_HDR_LONG  = 4'd6,
    ERR_EXT_CHAIN = 4'd7,
    ERR_LAND      = 4'd8,
    ERR_NON_IP    = 4'd9,
    ERR_NON_FLOW  = 4'd10,
    ERR_FRAGMENT  = 4'd11,
    ERR_TTL       = 4'd12
  } hd_err_e;

  localparam int ERR_CLASSES = 13;

  // Verdicts and pattern action classes; a larger value outranks a smaller one
  typedef enum logic [1:0] {
    VERDICT_FORWARD = 2'd0,
    VERDICT_MIRROR  = 2'd1,
    VERDICT_DROP    = 2'd2
  } hd_verdict_e;

  typedef enum logic [2:0] {
    TASK_PACKET   = 3'd0,
    TASK_EXPIRY   = 3'd1,
    TASK_EVICT    = 3'd2,
    TASK_RELEASE  = 3'd3,
    TASK_RENUMBER = 3'd4,
    TASK_RET_AGE  = 3'd5,
    TASK_RETRY    = 3'd6
  } hd_task_kind_e;

  typedef enum logic [3:0] {
    FLOW_NEW         = 4'd0,
    FLOW_UDP         = 4'd1,
    FLOW_SYN_SENT    = 4'd2,
    FLOW_SYN_RCVD    = 4'd3,
    FLOW_ESTABLISHED = 4'd4,
    FLOW_FIN_WAIT    = 4'd5,
    FLOW_CLOSING     = 4'd6,
    FLOW_CLOSED      = 4'd7,
    FLOW_UNTRACKED   = 4'd8
  } hd_flow_state_e;

  // Where a delivered context came from
  typedef enum logic [2:0] {
    CTX_FROM_HBM       = 3'd0,
    CTX_FROM_HALF_OPEN = 3'd1,
    CTX_FRESH          = 3'd2,
    CTX_UNTRACKED      = 3'd3,
    CTX_REREAD_FOUND   = 3'd4,
    CTX_REREAD_NONE    = 3'd5
  } hd_ctx_src_e;

  typedef enum logic [2:0] {
    WB_STATE_LINE    = 3'd0,
    WB_INSERT        = 3'd1,
    WB_DELETE        = 3'd2,
    WB_HALF_OPEN     = 3'd3,
    WB_HALF_OPEN_DEL = 3'd4,
    WB_NONE          = 3'd5
  } hd_wb_op_e;

  typedef enum logic [7:0] {
    EVENT_ALERT      = 8'd1,
    EVENT_EVICTION   = 8'd2,
    EVENT_TABLE_FULL = 8'd3,
    EVENT_FLOW_END   = 8'd4,
    EVENT_ERROR      = 8'd5,
    EVENT_RELEASE    = 8'd6
  } hd_event_type_e;

  typedef enum logic [7:0] {
    ALERT_CONFLICT       = 8'd1,
    ALERT_UNCHECKED      = 8'd2,
    ALERT_SYN_DATA       = 8'd3,
    ALERT_HALF_OPEN_LOST = 8'd4,
    ALERT_GAP            = 8'd5,
    ALERT_SYNACK_ACK     = 8'd6
  } hd_alert_e;

  typedef enum logic [7:0] {
    END_FIN    = 8'd1,
    END_RST    = 8'd2,
    END_EXPIRY = 8'd3,
    END_REUSE  = 8'd4
  } hd_end_reason_e;

  typedef enum logic [7:0] {
    MEMERR_HBM_READ   = 8'd1,
    MEMERR_HBM_WRITE  = 8'd2,
    MEMERR_POISONED   = 8'd3,
    MEMERR_HOST       = 8'd4,
    MEMERR_NO_BLOCK   = 8'd5,
    MEMERR_TIMER_LOST = 8'd6
  } hd_memerr_e;

  // Memory request sources, the top bits of every HBM ID
  typedef enum logic [1:0] {
    MSRC_CONTEXT = 2'd0,
    MSRC_TABLE   = 2'd1,
    MSRC_SEGMENT = 2'd2,
    MSRC_TIMER   = 2'd3
  } hd_mem_src_e;

  typedef enum logic [1:0] {
    LOAD_TRANSITION  = 2'd0,
    LOAD_CLASS_MAP   = 2'd1,
    LOAD_OUTPUT_LIST = 2'd2,
    LOAD_ACTION      = 2'd3
  } hd_load_target_e;

  // TCP flag bit positions in the header's flag byte
  localparam int TCP_FIN = 0;
  localparam int TCP_SYN = 1;
  localparam int TCP_RST = 2;
  localparam int TCP_PSH = 3;
  localparam int TCP_ACK = 4;
  localparam int TCP_URG = 5;
  localparam int TCP_ECE = 6;
  localparam int TCP_CWR = 7;

  // Field mask bits; a set bit keeps the field in the key
  localparam int MASK_ADDRESSES = 0;
  localparam int MASK_PORTS = 1;
  localparam int MASK_PROTOCOL = 2;
  localparam int MASK_OUTER_VLAN = 3;
  localparam int MASK_INNER_VLAN = 4;

  // ---------------------------------------------------------------------------
  // Canonical key
  // ---------------------------------------------------------------------------

  // Byte 0 of the key string is bits [327:320]. IPv4 addresses sit in the low
  // four bytes of their sixteen. VLAN IDs are 12 bits each, outer first.
  typedef struct packed {
    logic [7:0]   ip_version;
    logic [127:0] addr_low;
    logic [127:0] addr_high;
    logic [15:0]  port_low;
    logic [15:0]  port_high;
    logic [7:0]   protocol;
    logic [11:0]  outer_vlan;
    logic [11:0]  inner_vlan;
  } hd_key_t;

  // ---------------------------------------------------------------------------
  // Descriptor
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic [SEQ_W-1:0] ack;
    logic [7:0]       flags;
    logic [15:0]      window;
    logic             wscale_valid;
    logic [3:0]       wscale;
    logic             ts_valid;
    logic [31:0]      ts_value;
    logic [31:0]      ts_echo;
  } hd_tcp_hdr_t;

  typedef struct packed {
    hd_err_e                err;
    logic                   is_ipv6;
    logic                   is_tcp;
    logic                   dir;
    hd_key_t                key;
    logic [FLOW_ID_W-1:0]   flow_id;
    logic [BUCKET_BITS-1:0] bucket1;
    logic [BUCKET_BITS-1:0] bucket2;
    logic [FP_W-1:0]        fp;
    hd_tcp_hdr_t            tcp;
    logic [7:0]             ttl;
    logic [7:0]             payload_offset;
    logic [LEN_W-1:0]       payload_len;
    logic [LEN_W-1:0]       frame_len;
    logic [TIME_W-1:0]      timestamp;
  } hd_desc_t;

  // ---------------------------------------------------------------------------
  // Lookup, context request and delivery
  // ---------------------------------------------------------------------------

  typedef struct packed {
    hd_task_kind_e          kind;
    logic [HANDLE_W-1:0]    handle;
    hd_key_t                key;
    logic [FLOW_ID_W-1:0]   flow_id;
    logic [BUCKET_BITS-1:0] bucket1;
    logic [BUCKET_BITS-1:0] bucket2;
    logic [FP_W-1:0]        fp;
    logic                   is_tcp;
    logic                   dir;
    logic [7:0]             tcp_flags;
    logic [SEQ_W-1:0]       seq;
    logic [SEQ_W-1:0]       ack;
    logic [TIME_W-1:0]      timestamp;
    logic                   slot_valid;
    logic [SLOT_W-1:0]      slot;
  } hd_lookup_t;

  typedef struct packed {
    logic [ENGINE_W-1:0]    engine;
    logic [CELL_W-1:0]      cell_index;
    logic                   reread;
    hd_key_t                key;
    logic [FLOW_ID_W-1:0]   flow_id;
    logic [BUCKET_BITS-1:0] bucket1;
    logic [BUCKET_BITS-1:0] bucket2;
    logic [FP_W-1:0]        fp;
    logic                   is_tcp;
    logic                   dir;
    logic [7:0]             tcp_flags;
    logic [SEQ_W-1:0]       seq;
    logic [SEQ_W-1:0]       ack;
    logic [TIME_W-1:0]      timestamp;
    logic                   slot_valid;
    logic [SLOT_W-1:0]      slot;
  } hd_ctx_req_t;

  // ---------------------------------------------------------------------------
  // Flow record
  // ---------------------------------------------------------------------------

  // Bucket choices and fingerprint kept in the key line, so relocation and
  // tasks by slot find a record's buckets without hashing its key again
  typedef struct packed {
    logic [15:0]            spare;
    logic [FP_W-1:0]        fp;
    logic [BUCKET_BITS-1:0] bucket1;
    logic [BUCKET_BITS-1:0] bucket2;
  } hd_key_hashes_t;

  // Key line, written at insert. Fields are byte aligned so hd_age can
  // rewrite the timer field alone with byte strobes.
  typedef struct packed {
    logic [7:0]           flags;
    hd_key_hashes_t       hashes;
    hd_key_t              key;
    logic [FLOW_ID_W-1:0] flow_id;
    logic [TIME_W-1:0]    created;
    logic                 timer_valid;
    logic [2:0]           timer_spare;
    logic [TICK_W-1:0]    timer_tick;
  } hd_key_line_t;

  localparam int KEY_LINE_VALID = 0;

  // Retained store sizes, ahead of the state line and configuration
  localparam int RET_PAGE_BITS = 20;
  localparam int RET_PAGE_W = RET_PAGE_BITS;
  localparam int RET_PAGE_BYTES = 4096;
  localparam int RET_PAGE_SHIFT = $clog2(RET_PAGE_BYTES);
  localparam int RET_ENTRIES = 256;
  localparam int RET_ENTRY_W = $clog2(RET_ENTRIES);
  localparam int RET_WINDOW_MAX = RET_ENTRIES - 1;
  localparam int RET_WINDOW_W = RET_ENTRY_W;
  localparam int RET_DIST_W = 20;
  localparam int RET_TICK_W = 8;
  localparam int RET_COMPARES = 16;
  localparam int RET_EVENT_REASON_AGE = 1;

  // The span of a direction as the state line holds it. The acknowledgement
  // point is scan_point - ack_distance. scan_point ends at the last byte, and
  // fin marks a FIN that took effect after it, which only the release record
  // counts.
  typedef struct packed {
    logic [RET_PAGE_W-1:0] retainer;
    logic [RET_PAGE_W-1:0] scan_page;
    logic [SEQ_W-1:0]      scan_point;
    logic [RET_DIST_W-1:0] ack_distance;
    logic                  fin;
  } hd_ret_span_t;

  // Spans that a RETAIN_AGE control task let go of, by direction
  typedef struct packed {
    logic [1:0]         released;
    hd_ret_span_t [1:0] span;
  } hd_ret_done_t;

  localparam int WRAP_W = 12;
  // The state line keeps the timestamp in units of 1,024 ns
  localparam int LAST_TIME_W = 40;
  localparam int LAST_TIME_SHIFT = 10;

  typedef struct packed {
    logic isn_valid;
    logic fin_seen;
    logic fin_acked;
    logic rst_seen;
  } hd_dir_flags_t;

  // The window edge is the acknowledgement point, next_seq - ack_distance,
  // plus window shifted by the other direction's scale
  typedef struct packed {
    logic [RET_TICK_W-1:0] ack_tick;
    logic [RET_DIST_W-1:0] ack_distance;
    logic [RET_PAGE_W-1:0] scan_page;
    logic [RET_PAGE_W-1:0] retainer;
    hd_dir_flags_t         flags;
    logic [7:0]            tcp_flags;
    logic [31:0]           packets;
    logic [3:0]            wscale;
    logic [15:0]           window;
    logic [STATE_W-1:0]    astate;
    logic [WRAP_W-1:0]     wrap;
    logic [SEQ_W-1:0]      isn;
    logic [SEQ_W-1:0]      next_seq;
  } hd_dir_state_t;

  typedef struct packed {
    logic untracked;
    logic reread_done;
    logic parked;
  } hd_flow_flags_t;

  // State line, written at every write-back
  typedef struct packed {
    hd_flow_state_e         state;
    hd_verdict_e            verdict;
    hd_flow_flags_t         flags;
    logic                   holder_valid;
    logic [HOLDER_W-1:0]    holder;
    logic [LAST_TIME_W-1:0] last_time;
    logic [LOAD_W-1:0]      load_number;
    hd_dir_state_t          dir1;
    hd_dir_state_t          dir0;
  } hd_state_line_t;

  typedef struct packed {
    hd_state_line_t state_line;
    hd_key_line_t   key_line;
  } hd_record_t;

  // Line 0 of a record is the key line, line 1 the state line
  localparam int KEY_LINE_INDEX = 0;
  localparam int STATE_LINE_INDEX = 1;

  typedef struct packed {
    logic [ENGINE_W-1:0] engine;
    logic [CELL_W-1:0]   cell_index;
    hd_ctx_src_e         source;
    logic                slot_valid;
    logic [SLOT_W-1:0]   slot;
    hd_record_t          record;
  } hd_ctx_dlv_t;

  // ---------------------------------------------------------------------------
  // Tasks, completions, releases and write-back
  // ---------------------------------------------------------------------------

  // For control tasks the handle field carries the requester's tag. alloc
  // marks the task that opened its cell, so the engine drops the old context.
  typedef struct packed {
    logic [ENGINE_W-1:0] engine;
    logic [CELL_W-1:0]   cell_index;
    hd_task_kind_e       kind;
    logic [HANDLE_W-1:0] handle;
    logic                reread;
    logic                alloc;
  } hd_task_t;

  // A read-back frame from the segment store completes with readback set. It
  // releases its frame but holds no cell reference and has no control outcome.
  typedef struct packed {
    logic [ENGINE_W-1:0] engine;
    logic [CELL_W-1:0]   cell_index;
    hd_task_kind_e       kind;
    logic [HANDLE_W-1:0] handle;
    logic                has_frame;
    hd_verdict_e         verdict;
    logic                flow_active;
    logic                readback;
    logic                strip;
    hd_ret_done_t        ret;
  } hd_cpl_t;

  // strip forwards the frame with its TCP payload removed, and its IP and TCP
  // lengths and checksums rewritten
  typedef struct packed {
    logic [HANDLE_W-1:0] handle;
    hd_verdict_e         verdict;
    logic                strip;
  } hd_release_t;

  typedef struct packed {
    logic [ENGINE_W-1:0] engine;
    logic [CELL_W-1:0]   cell_index;
  } hd_cell_ref_t;

  typedef struct packed {
    logic [ENGINE_W-1:0] engine;
    logic [CELL_W-1:0]   cell_index;
    logic [GEN_W-1:0]    gen;
  } hd_wb_cmd_t;

  typedef struct packed {
    logic [ENGINE_W-1:0] engine;
    logic [CELL_W-1:0]   cell_index;
    logic [GEN_W-1:0]    gen;
    logic                slot_valid;
    logic [SLOT_W-1:0]   slot;
  } hd_wb_done_t;

  typedef struct packed {
    logic              slot_valid;
    logic [SLOT_W-1:0] slot;
    logic              holding;
    hd_record_t        record;
  } hd_snapshot_t;

  // Binder's tag of a flow-table operation, echoed in its answer
  localparam int WB_ID_W = 4;

  typedef struct packed {
    hd_wb_op_e              op;
    logic [ENGINE_W-1:0]    engine;
    logic [CELL_W-1:0]      cell_index;
    logic                   slot_valid;
    logic [SLOT_W-1:0]      slot;
    logic [BUCKET_BITS-1:0] bucket1;
    logic [BUCKET_BITS-1:0] bucket2;
    logic [FP_W-1:0]        fp;
    hd_record_t             record;
    logic [WB_ID_W-1:0]     id;
  } hd_ftab_wb_t;

  typedef struct packed {
    logic [ENGINE_W-1:0] engine;
    logic [CELL_W-1:0]   cell_index;
    logic                slot_valid;
    logic [SLOT_W-1:0]   slot;
    logic                table_full;
    logic [WB_ID_W-1:0]  id;
    logic                refused;
  } hd_ftab_wb_rsp_t;

  // Teardown notice from the binder to the timer and accounting unit
  typedef struct packed {
    hd_end_reason_e    reason;
    logic              slot_valid;
    logic [SLOT_W-1:0] slot;
    hd_record_t        record;
  } hd_teardown_t;

  // Task by slot, asked by hd_age and the segment store
  typedef struct packed {
    hd_task_kind_e        kind;
    logic [SLOT_W-1:0]    slot;
    logic [FLOW_ID_W-1:0] flow_id;
    logic [HANDLE_W-1:0]  tag;
  } hd_slot_task_t;

  typedef struct packed {
    hd_task_kind_e       kind;
    logic [HANDLE_W-1:0] tag;
    logic                found;
    logic                flow_active;
    hd_ret_done_t        ret;
  } hd_ctl_done_t;

  // Slot ownership changes, from the flow table to the timer wheel
  typedef enum logic [1:0] {
    NOTE_INSERT = 2'd0,
    NOTE_MOVE   = 2'd1,
    NOTE_REMOVE = 2'd2
  } hd_slot_note_e;

  // The stamp is the one the key line's timer field got, and the state picks
  // the timeout an insert's entry is placed by
  localparam int TIMER_STAMP_W = 32 - SLOT_W;

  typedef struct packed {
    hd_slot_note_e            kind;
    logic [FLOW_ID_W-1:0]     flow_id;
    logic [SLOT_W-1:0]        slot;
    logic [SLOT_W-1:0]        old_slot;
    logic [TIMER_STAMP_W-1:0] stamp;
    hd_flow_state_e           state;
  } hd_slot_note_t;

  // Timer region block: word 0 links the chain, words 1 to 7 hold entries
  typedef struct packed {
    logic [FLOW_ID_W-1:0] flow_id;
    logic [31-SLOT_W:0]   spare;
    logic [SLOT_W-1:0]    slot;
  } hd_timer_entry_t;

  typedef struct packed {
    logic                      next_valid;
    logic [62-TIMER_BLOCK_W:0] spare;
    logic [TIMER_BLOCK_W-1:0]  next;
  } hd_timer_link_t;

  // ---------------------------------------------------------------------------
  // Memory requests
  // ---------------------------------------------------------------------------

  // A read fetches 1 to 4 consecutive lines. A write carries one line with
  // byte strobes. group_last marks the final read of a context tag's group.
  typedef struct packed {
    logic                       write;
    logic [HBM_LINE_ADDR_W-1:0] line;
    logic [1:0]                 lines_minus_one;
    logic [TAG_W-1:0]           tag;
    logic                       group_last;
    logic [LINE_BYTES-1:0]      strobe;
    logic [LINE_W-1:0]          data;
  } hd_mem_req_t;

  typedef struct packed {
    logic              write;
    logic [TAG_W-1:0]  tag;
    logic [1:0]        index;
    logic              last;
    logic              error;
    logic [LINE_W-1:0] data;
  } hd_mem_rsp_t;

  // ---------------------------------------------------------------------------
  // Host records
  // ---------------------------------------------------------------------------

  // Fields are little-endian in host memory; kind is byte 0 of the record
  typedef struct packed {
    logic [TIME_W-1:0]    time_ns;
    logic [FLOW_ID_W-1:0] flow_id;
    logic [31:0]          slot;
    logic [31:0]          count;
    logic [15:0]          flags;
    logic [7:0]           reason;
    hd_event_type_e       kind;
  } hd_event_hdr_t;

  localparam int EVENT_BODY_W = EVENT_W - $bits(hd_event_hdr_t);

  typedef struct packed {
    logic [31:0] packets;
    logic [63:0] bytes;
    logic [7:0]  tcp_flags;
    logic [23:0] spare;
  } hd_end_dir_t;

  typedef struct packed {
    logic [EVENT_BODY_W-KEY_W-2*TIME_W-2*$bits(hd_end_dir_t)-1:0] spare;
    hd_key_t                                                      key;
    logic [TIME_W-1:0]                                            first_time;
    logic [TIME_W-1:0]                                            last_time;
    hd_end_dir_t                                                  dir1;
    hd_end_dir_t                                                  dir0;
  } hd_end_body_t;

  typedef struct packed {
    logic        valid;
    logic        dir;
    logic [5:0]  spare;
    logic [23:0] length;
    logic [31:0] start_seq;
  } hd_skip_range_t;

  typedef struct packed {
    logic [EVENT_BODY_W-HOLDER_RUNS*$bits(hd_skip_range_t)-1:0] spare;
    hd_skip_range_t [HOLDER_RUNS-1:0]                           ranges;
  } hd_evict_body_t;

  typedef struct packed {
    logic [EVENT_BODY_W-KEY_W-8-2*SEQ_W-1:0] spare;
    hd_key_t                                 key;
    logic [7:0]                              dir;
    logic [SEQ_W-1:0]                        seq;
    logic [SEQ_W-1:0]                        length;
  } hd_alert_body_t;

  typedef struct packed {
    hd_event_hdr_t           hdr;
    logic [EVENT_BODY_W-1:0] body;
  } hd_event_t;

  // Hit block: a 32-byte header sent as two 128-bit words, bits [127:0]
  // first, then entries four to a word with entry 0 in bits [31:0]
  typedef struct packed {
    logic [TIME_W-1:0]    timestamp;
    logic [63:0]          base_offset;
    logic [FLOW_ID_W-1:0] flow_id;
    logic [31:0]          slot;
    logic [15:0]          engine;
    logic [7:0]           flags;
    logic [7:0]           dir;
    logic [15:0]          entries;
    logic [15:0]          marker;
  } hd_hit_hdr_t;

  localparam logic [15:0] HIT_MARKER = 16'h4842;
  localparam int HIT_BLOCK_MAX = 64;

  typedef struct packed {
    logic [PATTERN_W-1:0]  pattern;
    logic [31-PATTERN_W:0] offset;
  } hd_hit_entry_t;

  // ---------------------------------------------------------------------------
  // Automaton load
  // ---------------------------------------------------------------------------

  typedef struct packed {
    hd_load_target_e target;
    logic [16:0]     address;
    logic [31:0]     data;
  } hd_load_t;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                      enable;
    logic                      pause;
    logic [FIELD_MASK_W-1:0]   field_mask;
    logic [TOEPLITZ_KEY_W-1:0] toeplitz_key;
    logic [7:0]                min_ttl;
    logic [ERR_CLASSES-1:0]    err_drop;
    hd_verdict_e               untracked_verdict;
    hd_verdict_e               syn_data_verdict;
    logic                      skip_forward;
    logic                      window_check;
    logic                      disabled_drop;
    // Timeouts in units of 1,024 ns
    logic [31:0]               timeout_established;
    logic [31:0]               timeout_closing;
    logic [31:0]               timeout_closed;
    logic [31:0]               timeout_udp;
    logic [31:0]               tick_ns;
    logic [15:0]               alert_rate;
    logic [HBM_ADDR_W-1:0]     table_base;
    logic [HBM_ADDR_W-1:0]     segment_base;
    logic [HBM_ADDR_W-1:0]     timer_base;
    // log2 of the buckets in use, TABLE_BUCKET_BITS_MIN to BUCKET_BITS
    logic [4:0]                table_bucket_bits;
    logic [HBM_ADDR_W-1:0]     retain_base;
    logic [RET_PAGE_W:0]       retain_pages;
    logic [RET_WINDOW_W-1:0]   retain_window;
    logic [RET_TICK_W-1:0]     retain_age;
    // Segment region in chunks, and free chunks below which eviction starts
    logic [$clog2(CHUNKS):0]   segment_chunks;
    logic [$clog2(CHUNKS):0]   segment_watermark;
    logic [TICK_W-1:0]         wheel_horizon;
  } hd_cfg_t;

  // ---------------------------------------------------------------------------
  // Register map (byte offsets on the register bus)
  // ---------------------------------------------------------------------------

  localparam logic [CSR_ADDR_W-1:0] CSR_ID = 12'h000;
  localparam logic [CSR_ADDR_W-1:0] CSR_VERSION = 12'h004;
  localparam logic [CSR_ADDR_W-1:0] CSR_CTRL = 12'h008;
  localparam logic [CSR_ADDR_W-1:0] CSR_STATUS = 12'h00C;
  localparam logic [CSR_ADDR_W-1:0] CSR_ERR_STATUS = 12'h010;
  localparam logic [CSR_ADDR_W-1:0] CSR_IRQ_STATUS = 12'h014;
  localparam logic [CSR_ADDR_W-1:0] CSR_IRQ_ENABLE = 12'h018;
  localparam logic [CSR_ADDR_W-1:0] CSR_IRQ_COUNT = 12'h01C;
  localparam logic [CSR_ADDR_W-1:0] CSR_IRQ_TIMER = 12'h020;
  localparam logic [CSR_ADDR_W-1:0] CSR_PAGES = 12'h028;
  localparam logic [CSR_ADDR_W-1:0] CSR_FIELD_MASK = 12'h030;
  localparam logic [CSR_ADDR_W-1:0] CSR_MIN_TTL = 12'h034;
  localparam logic [CSR_ADDR_W-1:0] CSR_ERR_DROP = 12'h038;
  localparam logic [CSR_ADDR_W-1:0] CSR_POLICY = 12'h03C;
  localparam logic [CSR_ADDR_W-1:0] CSR_TOEPLITZ_KEY = 12'h040;
  localparam logic [CSR_ADDR_W-1:0] CSR_TIMEOUT_EST = 12'h070;
  localparam logic [CSR_ADDR_W-1:0] CSR_TIMEOUT_CLOSING = 12'h074;
  localparam logic [CSR_ADDR_W-1:0] CSR_TIMEOUT_CLOSED = 12'h078;
  localparam logic [CSR_ADDR_W-1:0] CSR_TIMEOUT_UDP = 12'h07C;
  localparam logic [CSR_ADDR_W-1:0] CSR_TICK_NS = 12'h080;
  localparam logic [CSR_ADDR_W-1:0] CSR_ALERT_RATE = 12'h084;
  localparam logic [CSR_ADDR_W-1:0] CSR_TABLE_BASE_LO = 12'h090;
  localparam logic [CSR_ADDR_W-1:0] CSR_TABLE_BASE_HI = 12'h094;
  localparam logic [CSR_ADDR_W-1:0] CSR_SEGMENT_BASE_LO = 12'h098;
  localparam logic [CSR_ADDR_W-1:0] CSR_SEGMENT_BASE_HI = 12'h09C;
  localparam logic [CSR_ADDR_W-1:0] CSR_TIMER_BASE_LO = 12'h0A0;
  localparam logic [CSR_ADDR_W-1:0] CSR_TIMER_BASE_HI = 12'h0A4;
  localparam logic [CSR_ADDR_W-1:0] CSR_TABLE_BUCKETS = 12'h0A8;
  localparam logic [CSR_ADDR_W-1:0] CSR_HIT_BASE_LO = 12'h0B0;
  localparam logic [CSR_ADDR_W-1:0] CSR_HIT_BASE_HI = 12'h0B4;
  localparam logic [CSR_ADDR_W-1:0] CSR_HIT_SIZE = 12'h0B8;
  localparam logic [CSR_ADDR_W-1:0] CSR_HIT_PROD_LO = 12'h0BC;
  localparam logic [CSR_ADDR_W-1:0] CSR_HIT_PROD_HI = 12'h0C0;
  localparam logic [CSR_ADDR_W-1:0] CSR_HIT_CONS = 12'h0C4;
  localparam logic [CSR_ADDR_W-1:0] CSR_EVT_BASE_LO = 12'h0D0;
  localparam logic [CSR_ADDR_W-1:0] CSR_EVT_BASE_HI = 12'h0D4;
  localparam logic [CSR_ADDR_W-1:0] CSR_EVT_SIZE = 12'h0D8;
  localparam logic [CSR_ADDR_W-1:0] CSR_EVT_PROD_LO = 12'h0DC;
  localparam logic [CSR_ADDR_W-1:0] CSR_EVT_PROD_HI = 12'h0E0;
  localparam logic [CSR_ADDR_W-1:0] CSR_EVT_CONS = 12'h0E4;
  localparam logic [CSR_ADDR_W-1:0] CSR_LOAD_ADDR_LO = 12'h100;
  localparam logic [CSR_ADDR_W-1:0] CSR_LOAD_ADDR_HI = 12'h104;
  localparam logic [CSR_ADDR_W-1:0] CSR_RETAIN_BASE_LO = 12'h110;
  localparam logic [CSR_ADDR_W-1:0] CSR_RETAIN_BASE_HI = 12'h114;
  localparam logic [CSR_ADDR_W-1:0] CSR_RETAIN_PAGES = 12'h118;
  localparam logic [CSR_ADDR_W-1:0] CSR_RETAIN_WINDOW = 12'h11C;
  localparam logic [CSR_ADDR_W-1:0] CSR_RETAIN_AGE = 12'h120;
  localparam logic [CSR_ADDR_W-1:0] CSR_WHEEL_HORIZON = 12'h124;
  localparam logic [CSR_ADDR_W-1:0] CSR_SEGMENT_CHUNKS = 12'h128;
  localparam logic [CSR_ADDR_W-1:0] CSR_SEGMENT_WATERMARK = 12'h12C;
  localparam logic [CSR_ADDR_W-1:0] CSR_COUNTERS = 12'h400;

  localparam logic [31:0] HD_ID_VALUE = 32'h4844_5049;
  localparam logic [31:0] HD_VERSION_VALUE = 32'h0001_0000;

  // CTRL bits
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_PAUSE = 1;
  localparam int CTRL_TABLE_CLEAR = 2;
  localparam int CTRL_LOAD_START = 3;

  // STATUS bits
  localparam int STATUS_DRAINED = 0;
  localparam int STATUS_CLEAR_BUSY = 1;
  localparam int STATUS_LOAD_BUSY = 2;
  localparam int STATUS_LOAD_DONE = 3;
  localparam int STATUS_LOAD_REFUSED = 4;
  localparam int STATUS_LOAD_NUMBER = 8;

  // ERR_STATUS bits (sticky, write one to clear)
  localparam int ERRST_HBM_READ = 0;
  localparam int ERRST_HBM_WRITE = 1;
  localparam int ERRST_HOST = 2;
  localparam int ERRST_TABLE_FULL = 3;
  localparam int ERRST_LOADER = 4;

  // IRQ bits
  localparam int IRQ_HIT = 0;
  localparam int IRQ_EVENT = 1;
  localparam int IRQ_ERROR = 2;

  // ---------------------------------------------------------------------------
  // Counters, 64 bits each at CSR_COUNTERS + 8 * index
  // ---------------------------------------------------------------------------

  typedef enum logic [5:0] {
    CNT_RX_FRAMES        = 6'd0,
    CNT_RX_BYTES         = 6'd1,
    CNT_TX_FRAMES        = 6'd2,
    CNT_TX_BYTES         = 6'd3,
    CNT_DROP_FRAMES      = 6'd4,
    CNT_MIRROR_FRAMES    = 6'd5,
    CNT_BYPASS_FRAMES    = 6'd6,
    CNT_LOOKUPS          = 6'd7,
    CNT_CELL_HITS        = 6'd8,
    CNT_CELL_MISSES      = 6'd9,
    CNT_REF_CAP_DROPS    = 6'd10,
    CNT_UNTRACKED        = 6'd11,
    CNT_OUT_OF_WINDOW    = 6'd12,
    CNT_RETRANSMIT       = 6'd13,
    CNT_HELD_DROPS       = 6'd14,
    CNT_INSERTS          = 6'd15,
    CNT_DELETES          = 6'd16,
    CNT_TABLE_FULL       = 6'd17,
    CNT_HALF_OPEN_HITS   = 6'd18,
    CNT_HBM_READS        = 6'd19,
    CNT_HBM_WRITES       = 6'd20,
    CNT_HITS             = 6'd21,
    CNT_ALERTS           = 6'd22,
    CNT_ALERTS_DROPPED   = 6'd23,
    CNT_EVICTIONS        = 6'd24,
    CNT_FLOW_ENDS        = 6'd25,
    CNT_HIT_RING_STALL   = 6'd26,
    CNT_EVT_RING_STALL   = 6'd27,
    CNT_MEM_ERRORS       = 6'd28,
    CNT_PAGE_LIMIT_DROPS = 6'd29,
    CNT_HELD_SEGMENTS    = 6'd30,
    CNT_UNCHECKED        = 6'd31,
    CNT_ERR_BASE         = 6'd32,
    CNT_CONFLICTS        = 6'd45,
    CNT_SEGMENT_ERRORS   = 6'd46,
    CNT_REFUSED_INSERTS  = 6'd47,
    CNT_RETAIN_WINDOW    = 6'd48,
    CNT_RETAIN_FULL      = 6'd49,
    CNT_RETAIN_BUSY      = 6'd50,
    CNT_ACK_AHEAD        = 6'd51,
    CNT_STRIPPED         = 6'd52,
    CNT_RETAIN_CONFLICTS = 6'd53,
    CNT_RETAIN_RELEASES  = 6'd54,
    CNT_RETAIN_SLIDES    = 6'd55,
    CNT_PARK_REFUSED     = 6'd56,
    CNT_PARKED_DROPS     = 6'd57,
    CNT_EARLY_DATA_DROPS = 6'd58,
    CNT_WHEEL_NO_BLOCK   = 6'd59,
    CNT_SYN_DATA         = 6'd60,
    CNT_SYNACK_DROPS     = 6'd61
  } hd_counter_e;

  // The segment store's two counters, the refused inserts and the eight of
  // the retained copy follow the error classes
  localparam int COUNTERS = 62;

  // Increments gathered at the top level each cycle; the engine events are
  // sums over the 20 engines
  typedef struct packed {
    logic                   rx_frame;
    logic [LEN_W-1:0]       rx_bytes;
    logic                   tx_frame;
    logic [LEN_W-1:0]       tx_bytes;
    logic                   drop_frame;
    logic                   mirror_frame;
    logic                   bypass_frame;
    logic                   lookup;
    logic                   cell_hit;
    logic                   cell_miss;
    logic                   ref_cap_drop;
    logic                   page_limit_drop;
    logic [4:0]             untracked;
    logic [4:0]             out_of_window;
    logic [4:0]             retransmit;
    logic [4:0]             held_drop;
    logic                   insert;
    logic                   remove;
    logic                   table_full;
    logic                   refused_insert;
    logic                   half_open_hit;
    logic                   hbm_read;
    logic                   hbm_write;
    logic [7:0]             hits;
    logic [1:0]             flow_end;
    logic                   mem_error;
    logic [ERR_CLASSES-1:0] err_class;
    logic [4:0]             retain_window_drop;
    logic [4:0]             retain_full_drop;
    logic                   retain_busy_drop;
    logic [4:0]             ack_ahead_drop;
    logic [4:0]             stripped;
    logic                   retain_conflict;
    logic                   retain_release;
    logic [4:0]             retain_slide;
    logic [4:0]             parked_drop;
    logic [4:0]             early_drop;
    logic [4:0]             syn_data;
    logic [4:0]             synack_drop;
    logic                   wheel_no_block;
    logic                   park_refused;
  } hd_stat_t;

  // ---------------------------------------------------------------------------
  // Segment store
  // ---------------------------------------------------------------------------

  localparam int CHUNK_W = $clog2(CHUNKS);
  localparam int EVICT_W = $clog2(EVICTIONS);

  typedef enum logic [2:0] {
    HOLD_HELD      = 3'd0,
    HOLD_HOLES     = 3'd1,
    HOLD_BYTES     = 3'd2,
    HOLD_SHARE     = 3'd3,
    HOLD_TABLE     = 3'd4,
    HOLD_UNCHECKED = 3'd5
  } hd_hold_status_e;

  // Sequence range [seq, seq + length + fin) of a segment above the scan point
  typedef struct packed {
    logic [CELL_W-1:0]    cell_index;
    logic                 holder_valid;
    logic [HOLDER_W-1:0]  holder;
    logic                 slot_valid;
    logic [SLOT_W-1:0]    slot;
    logic [FLOW_ID_W-1:0] flow_id;
    logic                 dir;
    logic [SEQ_W-1:0]     scan_point;
    logic [SEQ_W-1:0]     seq;
    logic [LEN_W-1:0]     length;
    logic                 fin;
    logic [HANDLE_W-1:0]  handle;
    logic [LEN_W-1:0]     frame_len;
    logic [7:0]           payload_offset;
    logic [7:0]           tcp_flags;
    logic [TIME_W-1:0]    timestamp;
  } hd_hold_req_t;

  typedef struct packed {
    logic [CELL_W-1:0]   cell_index;
    hd_hold_status_e     status;
    logic [HOLDER_W-1:0] holder;
  } hd_hold_rsp_t;

  typedef enum logic [1:0] {
    SEGOP_ADVANCE = 2'd0,
    SEGOP_EVICT   = 2'd1,
    SEGOP_RELEASE = 2'd2
  } hd_seg_op_e;

  // For EVICT and RELEASE, seq and end_seq carry the scan points of
  // directions 0 and 1
  typedef struct packed {
    hd_seg_op_e           op;
    logic [CELL_W-1:0]    cell_index;
    logic                 holder_valid;
    logic [HOLDER_W-1:0]  holder;
    logic [FLOW_ID_W-1:0] flow_id;
    logic [EVICT_W-1:0]   tag;
    logic                 dir;
    logic [SEQ_W-1:0]     seq;
    logic [SEQ_W-1:0]     end_seq;
    logic [HANDLE_W-1:0]  handle;
    logic [7:0]           payload_offset;
  } hd_seg_flow_req_t;

  typedef enum logic [1:0] {
    SEGRSP_NONE     = 2'd0,
    SEGRSP_RUN      = 2'd1,
    SEGRSP_CONFLICT = 2'd2,
    SEGRSP_DONE     = 2'd3
  } hd_seg_rsp_e;

  // RUN is followed by deliveries up to END; holding tells whether the flow
  // keeps its holder
  typedef struct packed {
    logic [CELL_W-1:0] cell_index;
    hd_seg_rsp_e       status;
    logic              holding;
    logic [SEQ_W-1:0]  scan_end;
  } hd_seg_flow_rsp_t;

  typedef enum logic [1:0] {
    DLV_FRAME = 2'd0,
    DLV_SKIP  = 2'd1,
    DLV_END   = 2'd2
  } hd_dlv_kind_e;

  // The length of a frame is its payload length, and that of a skipped
  // range its sequence length. A frame's first skip bytes were already
  // scanned. drop marks a frame whose bytes differed from an earlier
  // arrival. holding on END tells the engine whether the flow still holds
  // segments.
  typedef struct packed {
    hd_dlv_kind_e        kind;
    logic [CELL_W-1:0]   cell_index;
    logic                dir;
    logic [HANDLE_W-1:0] handle;
    logic [SEQ_W-1:0]    seq;
    logic [SEQ_W-1:0]    length;
    logic [LEN_W-1:0]    skip;
    logic                drop;
    logic                holding;
  } hd_dlv_t;

  // Counter increments of the segment store
  typedef struct packed {
    logic held;
    logic held_drop;
    logic unchecked;
    logic conflict;
    logic eviction;
    logic copy_error;
    logic frame_drop;
  } hd_seg_stat_t;

  // ---------------------------------------------------------------------------
  // Retained store
  // ---------------------------------------------------------------------------

  // RET_UNDO gives back the last append of a span: span is the span the
  // append answered, seq and length the appended bytes
  typedef enum logic [2:0] {
    RET_APPEND  = 3'd0,
    RET_COMPARE = 3'd1,
    RET_ACK     = 3'd2,
    RET_RELEASE = 3'd3,
    RET_UNDO    = 3'd4
  } hd_ret_op_e;

  typedef enum logic [2:0] {
    RET_DONE   = 3'd0,
    RET_EQUAL  = 3'd1,
    RET_DIFFER = 3'd2,
    RET_WINDOW = 3'd3,
    RET_FULL   = 3'd4,
    RET_BUSY   = 3'd5,
    RET_ERROR  = 3'd6
  } hd_ret_outcome_e;

  // seq and length give the appended or compared bytes, or for RET_ACK the
  // new acknowledgement point in seq. offset is the frame byte of seq.
  typedef struct packed {
    logic [CELL_W-1:0]   cell_index;
    hd_ret_op_e          op;
    hd_ret_span_t        span;
    logic [SEQ_W-1:0]    seq;
    logic [LEN_W-1:0]    length;
    logic [HANDLE_W-1:0] handle;
    logic [LEN_W-1:0]    offset;
  } hd_ret_req_t;

  typedef struct packed {
    logic [CELL_W-1:0]     cell_index;
    hd_ret_outcome_e       outcome;
    logic [RET_PAGE_W-1:0] retainer;
    logic [RET_PAGE_W-1:0] scan_page;
    logic [RET_DIST_W-1:0] ack_distance;
  } hd_ret_rsp_t;

  // Release of a direction aged out by RETAIN_AGE, after its context let go
  typedef struct packed {
    logic [SLOT_W-1:0]    slot;
    logic [FLOW_ID_W-1:0] flow_id;
    logic                 dir;
    hd_ret_span_t         span;
  } hd_ret_age_t;

  typedef struct packed {
    logic window_drop;
    logic full_drop;
    logic busy_drop;
    logic conflict;
    logic release_event;
    logic mem_error;
  } hd_ret_stat_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic hd_verdict_e verdict_max(hd_verdict_e a, hd_verdict_e b);
    return (a > b) ? a : b;
  endfunction

  // The helpers below read only some fields of their arguments
  /* verilator lint_off UNUSEDSIGNAL */

  // Byte count of a direction: the stream offset of its scan point, less
  // the FIN once it took effect. A UDP direction keeps its ISN at all ones.
  function automatic logic [WRAP_W+SEQ_W-1:0] dir_bytes(hd_dir_state_t dir);
    logic [WRAP_W+SEQ_W-1:0] offset;
    offset = {dir.wrap, dir.next_seq + ~dir.isn};
    if (!dir.flags.isn_valid && dir.isn != '1) begin
      return '0;
    end
    return offset - (WRAP_W + SEQ_W)'(dir.flags.fin_seen);
  endfunction

  // Stored last time of a state line
  function automatic logic [LAST_TIME_W-1:0] line_stamp(logic [TIME_W-1:0] time_ns);
    return time_ns[LAST_TIME_SHIFT+:LAST_TIME_W];
  endfunction

  // Latest time at or before at_ns whose bits [49:10] equal the stored field
  function automatic logic [TIME_W-1:0] line_time(logic [LAST_TIME_W-1:0] stored,
                                                  logic [TIME_W-1:0] at_ns);
    localparam int HIGH_W = TIME_W - LAST_TIME_W - LAST_TIME_SHIFT;
    logic [HIGH_W-1:0] high;
    high = at_ns[TIME_W-1-:HIGH_W];
    if (stored == line_stamp(at_ns)) begin
      return at_ns;
    end
    if (stored > line_stamp(at_ns)) begin
      high = high - 1'b1;
    end
    return {high, stored, {LAST_TIME_SHIFT{1'b1}}};
  endfunction

  // line_time over two cycles: the first gives the time with the high bits of
  // at_ns and the borrow they take when the stored field lies ahead, and the
  // second subtracts the borrow
  function automatic logic [TIME_W-1:0] line_time_unborrowed(logic [LAST_TIME_W-1:0] stored,
                                                             logic [TIME_W-1:0] at_ns);
    if (stored == line_stamp(at_ns)) begin
      return at_ns;
    end
    return {at_ns[TIME_W-1:LAST_TIME_W+LAST_TIME_SHIFT], stored, {LAST_TIME_SHIFT{1'b1}}};
  endfunction

  function automatic logic line_time_borrow(logic [LAST_TIME_W-1:0] stored,
                                            logic [TIME_W-1:0] at_ns);
    return stored > line_stamp(at_ns);
  endfunction

  function automatic logic [TIME_W-1:0] line_time_borrowed(logic [TIME_W-1:0] unborrowed,
                                                           logic borrow);
    return unborrowed - (TIME_W'(borrow) << (LAST_TIME_W + LAST_TIME_SHIFT));
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Signed 32-bit sequence difference a - b
  function automatic logic signed [SEQ_W-1:0] seq_diff(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b);
    return $signed(a - b);
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
