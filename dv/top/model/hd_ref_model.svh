// =============================================================================
// hd_ref_model.svh: flow contexts, sequencing, verdicts and records
// =============================================================================

// -----------------------------------------------------------------------------
// Record layout
// -----------------------------------------------------------------------------

// Bit positions of the state line and its per-direction block, taken from
// the documents' tables rather than from the design's package (the layout
// with the retained copy's fields)
localparam int DIR_NEXT_SEQ     = 0;
localparam int DIR_ISN          = 32;
localparam int DIR_WRAP         = 64;
localparam int DIR_WRAP_W       = 12;
localparam int DIR_ASTATE       = 76;
localparam int DIR_WINDOW       = 88;
localparam int DIR_WSCALE       = 104;
localparam int DIR_PACKETS      = 108;
localparam int DIR_FLAGS        = 140;
localparam int DIR_RST_SEEN     = 148;
localparam int DIR_FIN_ACKED    = 149;
localparam int DIR_FIN_SEEN     = 150;
localparam int DIR_ISN_VALID    = 151;
localparam int DIR_RETAINER     = 152;
localparam int DIR_SCAN_PAGE    = 172;
localparam int DIR_ACK_DISTANCE = 192;
localparam int DIR_ACK_TICK     = 212;
localparam int DIR_BLOCK_W      = 220;

localparam int LINE_DIR0        = 0;
localparam int LINE_DIR1        = DIR_BLOCK_W;
localparam int LINE_LOAD        = 440;
localparam int LINE_LOAD_W      = 8;
localparam int LINE_LAST_TIME   = 448;
localparam int LINE_LAST_TIME_W = 40;
localparam int LINE_TIME_SHIFT  = 10;
localparam int LINE_HOLDER      = 488;
localparam int LINE_HOLDER_W    = 14;
localparam int LINE_HOLDER_VAL  = 502;
localparam int LINE_PARKED      = 503;
localparam int LINE_REREAD      = 504;
localparam int LINE_UNTRACKED   = 505;
localparam int LINE_VERDICT     = 506;
localparam int LINE_STATE       = 508;

// Key line bytes
localparam int KEY_CREATED      = 2;
localparam int KEY_FLOW_ID      = 10;
localparam int KEY_LAST_BYTE    = 54;
localparam int KEY_HASHES       = 55;
localparam int KEY_VALID        = 63;

// Counters, alert and error codes of the parked contexts, the SYN payload
// rules and the wheel, numbered as the documents give them
localparam int REF_COUNTERS           = 62;
localparam int INDEX_PARK_REFUSED     = 56;
localparam int INDEX_PARKED_DROPS     = 57;
localparam int INDEX_EARLY_DATA_DROPS = 58;
localparam int INDEX_WHEEL_NO_BLOCK   = 59;
localparam int INDEX_SYN_DATA         = 60;
localparam int INDEX_SYNACK_DROPS     = 61;
localparam int REF_ALERT_SYNACK_ACK   = 6;
localparam int REF_MEMERR_NO_BLOCK    = 5;
localparam int REF_MEMERR_BLOCK_LOST  = 6;

function automatic string ref_counter_name(int index);
  case (index)
    INDEX_PARK_REFUSED:     return "PARK_REFUSED";
    INDEX_PARKED_DROPS:     return "PARKED_DROPS";
    INDEX_EARLY_DATA_DROPS: return "EARLY_DATA_DROPS";
    INDEX_WHEEL_NO_BLOCK:   return "WHEEL_NO_BLOCK";
    INDEX_SYN_DATA:         return "SYN_DATA";
    INDEX_SYNACK_DROPS:     return "SYNACK_DROPS";
    default:                return $sformatf("counter %0d", index);
  endcase
endfunction

typedef struct {
  string name;
  int    lsb;
  int    width;
} hd_ref_field_t;

// Named fields of the state line, for reporting differences
function automatic void ref_state_fields(ref hd_ref_field_t fields[$]);
  string sides[2] = '{"dir0", "dir1"};
  int bases[2] = '{LINE_DIR0, LINE_DIR1};
  fields.delete();
  foreach (sides[d]) begin
    fields.push_back('{{sides[d], ".next_seq"}, bases[d] + DIR_NEXT_SEQ, 32});
    fields.push_back('{{sides[d], ".isn"}, bases[d] + DIR_ISN, 32});
    fields.push_back('{{sides[d], ".wrap"}, bases[d] + DIR_WRAP, DIR_WRAP_W});
    fields.push_back('{{sides[d], ".astate"}, bases[d] + DIR_ASTATE, 12});
    fields.push_back('{{sides[d], ".window"}, bases[d] + DIR_WINDOW, 16});
    fields.push_back('{{sides[d], ".wscale"}, bases[d] + DIR_WSCALE, 4});
    fields.push_back('{{sides[d], ".packets"}, bases[d] + DIR_PACKETS, 32});
    fields.push_back('{{sides[d], ".tcp_flags"}, bases[d] + DIR_FLAGS, 8});
    fields.push_back('{{sides[d], ".rst_seen"}, bases[d] + DIR_RST_SEEN, 1});
    fields.push_back('{{sides[d], ".fin_acked"}, bases[d] + DIR_FIN_ACKED, 1});
    fields.push_back('{{sides[d], ".fin_seen"}, bases[d] + DIR_FIN_SEEN, 1});
    fields.push_back('{{sides[d], ".isn_valid"}, bases[d] + DIR_ISN_VALID, 1});
    fields.push_back('{{sides[d], ".retainer"}, bases[d] + DIR_RETAINER, 20});
    fields.push_back('{{sides[d], ".scan_page"}, bases[d] + DIR_SCAN_PAGE, 20});
    fields.push_back('{{sides[d], ".ack_distance"}, bases[d] + DIR_ACK_DISTANCE, 20});
    fields.push_back('{{sides[d], ".ack_tick"}, bases[d] + DIR_ACK_TICK, 8});
  end
  fields.push_back('{"load_number", LINE_LOAD, LINE_LOAD_W});
  fields.push_back('{"last_time", LINE_LAST_TIME, LINE_LAST_TIME_W});
  fields.push_back('{"holder", LINE_HOLDER, LINE_HOLDER_W});
  fields.push_back('{"holder_valid", LINE_HOLDER_VAL, 1});
  fields.push_back('{"parked", LINE_PARKED, 1});
  fields.push_back('{"untracked", LINE_UNTRACKED, 1});
  fields.push_back('{"verdict", LINE_VERDICT, 2});
  fields.push_back('{"state", LINE_STATE, 4});
endfunction

function automatic longint unsigned ref_field(bit [511:0] line, hd_ref_field_t field);
  longint unsigned value = 0;
  for (int b = field.width - 1; b >= 0; b--) value = (value << 1) | longint'(line[field.lsb+b]);
  return value;
endfunction

// -----------------------------------------------------------------------------
// Records of the model
// -----------------------------------------------------------------------------

typedef class hd_ref_run;
typedef class hd_ref_seg;

class hd_ref_dir;
  bit [31:0] next_seq;
  bit [31:0] isn;
  bit [DIR_WRAP_W-1:0] wrap;
  int        astate;
  bit [31:0] window_edge;
  bit [15:0] window;
  bit [ 3:0] wscale;
  bit        wscale_seen;
  bit [31:0] packets;
  bit [39:0] bytes;
  bit [ 7:0] tcp_flags;
  bit        rst_seen;
  bit        fin_acked;
  bit        fin_seen;
  bit        isn_valid;
  bit [31:0] fin_seq;
  bytes_t    scanned;

  // Stream offset of the byte at sequence number seq
  function bit [63:0] offset_of(bit [31:0] seq);
    bit [31:0] low = seq - isn - 1;
    bit [31:0] here = next_seq - isn - 1;
    bit [DIR_WRAP_W-1:0] wraps = wrap;
    if (low < here && (here - low) > 32'h8000_0000) wraps++;
    if (low > here && (low - here) > 32'h8000_0000) wraps--;
    return 64'({wraps, low});
  endfunction

  // Move the scan point forward by count bytes, counting passes through zero
  function void advance(int unsigned count);
    bit [31:0] start = next_seq - isn - 1;
    bit [31:0] finish = start + count;
    if (count != 0 && finish < start) wrap++;
    next_seq += count;
  endfunction

  function hd_ref_dir copy();
    copy             = new();
    copy.next_seq    = next_seq;
    copy.isn         = isn;
    copy.wrap        = wrap;
    copy.astate      = astate;
    copy.window_edge = window_edge;
    copy.window      = window;
    copy.wscale      = wscale;
    copy.wscale_seen = wscale_seen;
    copy.packets     = packets;
    copy.bytes       = bytes;
    copy.tcp_flags   = tcp_flags;
    copy.rst_seen    = rst_seen;
    copy.fin_acked   = fin_acked;
    copy.fin_seen    = fin_seen;
    copy.isn_valid   = isn_valid;
    copy.fin_seq     = fin_seq;
    copy.scanned     = scanned;
  endfunction

  // Byte count of a flow-end record: the stream offset of the scan point,
  // less the sequence number that a FIN took
  function void take_end_bytes();
    bytes = 40'(64'({wrap, next_seq - isn - 1}) - 64'(fin_seen));
  endfunction

  // The retained copy's fields are left zero here and masked in the compare
  function bit [DIR_BLOCK_W-1:0] pack();
    bit [DIR_BLOCK_W-1:0] value = '0;
    value[DIR_NEXT_SEQ+:32]       = next_seq;
    value[DIR_ISN+:32]            = isn;
    value[DIR_WRAP+:DIR_WRAP_W]   = wrap;
    value[DIR_ASTATE+:12]         = 12'(astate);
    value[DIR_WINDOW+:16]         = window;
    value[DIR_WSCALE+:4]          = wscale;
    value[DIR_PACKETS+:32]        = packets;
    value[DIR_FLAGS+:8]           = tcp_flags;
    value[DIR_RST_SEEN]           = rst_seen;
    value[DIR_FIN_ACKED]          = fin_acked;
    value[DIR_FIN_SEEN]           = fin_seen;
    value[DIR_ISN_VALID]          = isn_valid;
    return value;
  endfunction
endclass

class hd_ref_flow;
  hd_ref_desc     desc;
  bit             ctx;
  bit             record;
  bit             established;
  bit             closed;
  bit             unchecked;
  bit             preloaded;
  bit             parked;
  bit             refused_once;
  hd_flow_state_e state;
  hd_verdict_e    verdict;
  longint         created;
  longint         last_time;
  int             initiator;
  hd_end_reason_e end_reason;
  int             end_event;
  int             load;
  hd_ref_dir      dirs        [2];
  hd_ref_run      runs        [$];
  // Chunks of the held runs, kept by the segment store model at each change
  int             held_chunks;

  function new(hd_ref_desc first_desc);
    desc = first_desc;
    dirs[0] = new();
    dirs[1] = new();
  endfunction

  // A flow known before any frame, without held runs
  function hd_ref_flow copy();
    copy              = new(desc);
    copy.ctx          = ctx;
    copy.record       = record;
    copy.established  = established;
    copy.closed       = closed;
    copy.unchecked    = unchecked;
    copy.preloaded    = preloaded;
    copy.parked       = parked;
    copy.refused_once = refused_once;
    copy.state        = state;
    copy.verdict      = verdict;
    copy.created      = created;
    copy.last_time    = last_time;
    copy.initiator    = initiator;
    copy.end_reason   = end_reason;
    copy.end_event    = end_event;
    copy.load         = load;
    copy.dirs[0]      = dirs[0].copy();
    copy.dirs[1]      = dirs[1].copy();
  endfunction

  // Key byte j sits at line byte 54 - j
  function bit [511:0] key_line();
    bit [511:0] line = '0;
    bit [63:0] hashes = {16'd0, desc.fp, 22'(desc.bucket1), 22'(desc.bucket2)};
    line[8*KEY_CREATED+:64] = 64'(created);
    line[8*KEY_FLOW_ID+:32] = desc.flow_id;
    foreach (desc.key[j]) line[8*(KEY_LAST_BYTE-j)+:8] = desc.key[j];
    line[8*KEY_HASHES+:64] = hashes;
    line[8*KEY_VALID] = 1'b1;
    return line;
  endfunction

  function bit [511:0] state_line();
    bit [511:0] line = '0;
    line[LINE_DIR0+:DIR_BLOCK_W] = dirs[0].pack();
    line[LINE_DIR1+:DIR_BLOCK_W] = dirs[1].pack();
    line[LINE_LOAD+:LINE_LOAD_W] = LINE_LOAD_W'(load);
    line[LINE_LAST_TIME+:LINE_LAST_TIME_W] = LINE_LAST_TIME_W'(last_time >> LINE_TIME_SHIFT);
    line[LINE_VERDICT+:2]        = 2'(verdict);
    line[LINE_STATE+:4]          = 4'(state);
    line[LINE_HOLDER_VAL]        = (runs.size() != 0);
    return line;
  endfunction
endclass

// One frame's expected outcome at egress
class hd_ref_expect;
  int     id;
  string  flow;
  bit     send;
  bit     mirror;
  bit     any_outcome;
  bit     held;
  int     order;
  bytes_t data;
  longint ts;
  string  note;
  // Frames of one group keep their order; empty means the flow's key
  string  group;
endclass

class hd_ref_block;
  bit     [31:0] flow_id;
  int            dir;
  bit            continuation;
  longint        ts;
  bit     [63:0] base;
  int            pattern      [$];
  int            offset       [$];

  function string id_text();
    return $sformatf("flow %08x dir %0d ts %0d base %0d cont %0b", flow_id, dir, ts, base,
                     continuation);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Reference model
// -----------------------------------------------------------------------------

typedef class hd_ref_age;
typedef class hd_ref_retain;

class hd_ref_model;
  hd_ref_cfg       cfg;
  hd_ref_automaton automaton;
  bit              loaded;
  int              load_number;
  hd_ref_flow      flows[string];
  string           flow_order    [       $];
  hd_ref_expect    expects       [       $];
  hd_ref_block     blocks        [       $];
  hd_event_t       events        [       $];
  hd_event_t       alternates    [int][$];
  longint unsigned counters      [REF_COUNTERS];
  longint unsigned open_frames;
  longint unsigned open_bytes;
  longint unsigned lost_records;
  string           log           [       $];
  hd_ref_age       age;
  hd_ref_retain    retain;
  hd_ref_seg       seg;
  int              completions;

  // Inserts refused by the block or finding no place, by the frame after
  // which each took effect, and the points at which each flow could have
  // been refused
  bit              refused_after [int];
  bit              full_after    [int];

  // TCP flows that a test lets find no place either at their first insert
  // or at the retry after a refusal, which differ only in REFUSED_INSERTS
  // and LOOKUPS, and how many of them found no place in this run
  bit              full_at_retry [string];
  int              retry_fulls;

  // Frames that the block dropped above their cell's page share, taken from
  // its output; such a frame leaves its flow's context as it was
  bit              share_drops   [int];
  int              eligible      [string][$];
  int              refusals;
  int              fulls;
  string           refusal_errors[$];

  // Where a parked insert's retry took effect: before the frames named in
  // retry_before, or, with use_output, before the first segment above the
  // scan point that the block sent. PARK_REFUSED and refusals that leave no
  // trace are left open only where a test says so.
  bit              retry_before  [int];
  bit              use_output;
  bit              sent_ids      [int];
  bit              traceless_open;
  bit              park_refusals_open;
  int              parked_drops;

  // Flows with records before traffic, in the state the test wrote them
  hd_ref_flow      seeds         [string];
  string           seed_order    [       $];

  function new(hd_ref_cfg settings, hd_ref_automaton patterns);
    cfg = settings;
    automaton = patterns;
    seg = new();
    loaded = (automaton != null);
    load_number = loaded ? 1 : 0;
  endfunction

  // A completed load while drained: a flow's next frame restarts both
  // directions at the root when its saved load number differs
  function void reload(hd_ref_automaton patterns);
    automaton = patterns;
    loaded = 1'b1;
    load_number = (load_number + 1) % 256;
  endfunction

  function void count(hd_counter_e index, longint unsigned amount = 1);
    counters[int'(index)] += amount;
  endfunction

  function void count_index(int index, longint unsigned amount = 1);
    counters[index] += amount;
  endfunction

  // A context in a handshake state neither holds nor retains
  static function bit handshake(hd_ref_flow flow);
    return flow.state inside {FLOW_SYN_SENT, FLOW_SYN_RCVD};
  endfunction

  // The initiator's ACK of the responder's ISN plus one, with the
  // initiator's ISN plus one as its sequence number
  static function bit completes(hd_ref_flow flow, hd_ref_desc desc);
    int dir = int'(desc.dir);
    return flow.state == FLOW_SYN_RCVD && desc.flags[TCP_ACK] && !desc.flags[TCP_SYN] &&
        dir == flow.initiator && desc.ack == flow.dirs[1-dir].isn + 1 &&
        desc.seq == flow.dirs[dir].isn + 1;
  endfunction

  // A parked flow's segment above its scan point is dropped until the
  // retry has inserted the flow
  function bit still_parked(hd_ref_flow flow, int id);
    if (!flow.parked) return 1'b0;
    if (retry_before.exists(id) || (use_output && sent_ids.exists(id))) begin
      flow.parked = 1'b0;
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  function void add_alert(hd_ref_flow flow, hd_alert_e reason, int dir, bit [31:0] seq,
                          bit [31:0] length);
    hd_event_t event_record = '0;
    hd_alert_body_t body = '0;
    event_record.hdr.kind = EVENT_ALERT;
    event_record.hdr.reason = reason;
    event_record.hdr.flags = 16'(dir);
    event_record.hdr.flow_id = flow.desc.flow_id;
    body.key = flow.desc.key_value;
    body.dir = 8'(dir);
    body.seq = seq;
    body.length = length;
    event_record.body = EVENT_BODY_W'(body);
    events.push_back(event_record);
    count(CNT_ALERTS);
  endfunction

  function void add_flow_end(hd_ref_flow flow);
    hd_event_t event_record = '0;
    hd_end_body_t body = '0;
    event_record.hdr.kind = EVENT_FLOW_END;
    event_record.hdr.reason = flow.end_reason;
    event_record.hdr.flow_id = flow.desc.flow_id;
    body.key = flow.desc.key_value;
    body.first_time = 64'(flow.created);
    body.last_time = 64'(flow.last_time);
    body.dir0.packets = flow.dirs[0].packets;
    body.dir0.bytes = 64'(flow.dirs[0].bytes);
    body.dir0.tcp_flags = flow.dirs[0].tcp_flags;
    body.dir1.packets = flow.dirs[1].packets;
    body.dir1.bytes = 64'(flow.dirs[1].bytes);
    body.dir1.tcp_flags = flow.dirs[1].tcp_flags;
    event_record.body = EVENT_BODY_W'(body);
    flow.end_event = events.size();
    events.push_back(event_record);
    count(CNT_FLOW_ENDS);
  endfunction

  // A frame that joins the closed cell before its write-back is counted in
  // the flow-end record, so each late frame adds an accepted variant
  function void late_frame(hd_ref_flow flow, hd_ref_desc desc, longint ts);
    hd_event_t variant;
    hd_end_body_t body;
    int index = flow.end_event;
    variant = alternates.exists(index) ? alternates[index][$] : events[index];
    body = hd_end_body_t'(variant.body);
    body.last_time = 64'(ts);
    if (desc.dir) begin
      body.dir1.packets++;
      body.dir1.bytes += 64'(desc.payload_len);
      body.dir1.tcp_flags |= desc.flags;
    end else begin
      body.dir0.packets++;
      body.dir0.bytes += 64'(desc.payload_len);
      body.dir0.tcp_flags |= desc.flags;
    end
    variant.body = EVENT_BODY_W'(body);
    alternates[index].push_back(variant);
  endfunction

  // ---------------------------------------------------------------------------
  // Scanning
  // ---------------------------------------------------------------------------

  // Scans payload[first:$] in direction dir and folds the hits into the
  // flow's verdict; base is the stream offset of payload[first]
  function void scan(hd_ref_flow flow, int dir, bytes_t payload, int first, bit [63:0] base,
                     longint ts);
    hd_ref_block block;
    int hits[$];
    if (!loaded || first >= payload.size()) return;
    for (int i = first; i < payload.size(); i++) flow.dirs[dir].scanned.push_back(payload[i]);
    for (int i = first; i < payload.size(); i++) begin
      flow.dirs[dir].astate = automaton.step(flow.dirs[dir].astate, payload[i], hits);
      foreach (hits[h]) begin
        if (block == null || block.pattern.size() == HIT_BLOCK_MAX) begin
          bit continuation = (block != null);
          block = new();
          block.flow_id = flow.desc.flow_id;
          block.dir = dir;
          block.ts = ts;
          block.base = base;
          block.continuation = continuation;
          blocks.push_back(block);
        end
        block.pattern.push_back(hits[h]);
        block.offset.push_back(i - first);
        count(CNT_HITS);
        flow.verdict = verdict_max(flow.verdict, hd_verdict_e'(automaton.actions[hits[h]]));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Frame processing
  // ---------------------------------------------------------------------------

  // Returns the frame's verdict; id and ts come from the accepted ingress frame
  function hd_ref_expect process(hd_frame frame);
    hd_ref_expect expect_frame = new();
    hd_ref_desc   desc = ref_parse(frame.data, cfg);
    hd_verdict_e  verdict;

    expect_frame.id    = frame.id;
    expect_frame.ts    = longint'(frame.ts);
    expect_frame.data  = frame.data;
    count(CNT_RX_FRAMES);
    count(CNT_RX_BYTES, 64'(frame.data.size()));

    if (!cfg.enable) begin
      expect_frame.flow = "bypass";
      verdict = cfg.disabled_drop ? VERDICT_DROP : VERDICT_FORWARD;
      count(CNT_BYPASS_FRAMES);
    end else if (desc.err != ERR_NONE) begin
      expect_frame.flow = "bypass";
      expect_frame.note = $sformatf("class %0d", int'(desc.err));
      verdict = cfg.err_drop[desc.err] ? VERDICT_DROP : VERDICT_FORWARD;
      count(CNT_BYPASS_FRAMES);
      count(hd_counter_e'(int'(CNT_ERR_BASE) + int'(desc.err)));
    end else if (share_drops.exists(frame.id)) begin
      expect_frame.flow = desc.key_text;
      expect_frame.note = "above the page share";
      count(CNT_LOOKUPS);
      count(CNT_PAGE_LIMIT_DROPS);
      verdict = VERDICT_DROP;
    end else begin
      expect_frame.flow = desc.key_text;
      count(CNT_LOOKUPS);
      verdict = flow_frame(desc, expect_frame);
    end

    expects.push_back(expect_frame);
    if (!expect_frame.held) settle_frame(expect_frame, verdict, -1);
    if (expect_frame.flow != "bypass" && flows.exists(expect_frame.flow)) begin
      hd_ref_flow flow = flows[expect_frame.flow];
      if (insertable(flow)) eligible[expect_frame.flow].push_back(frame.id);
      if (refused_after.exists(frame.id) || full_after.exists(frame.id)) begin
        refuse_insert(expect_frame.flow, frame.id, full_after.exists(frame.id));
      end
    end
    return expect_frame;
  endfunction

  // Egress outcome and counts of a frame at its completion. A held frame
  // completes when it is delivered, and order gives its place in its flow's
  // egress (a negative order takes the next place).
  function void settle_frame(hd_ref_expect expect_frame, hd_verdict_e verdict, int order);
    expect_frame.held   = 1'b0;
    if (order < 0) begin
      expect_frame.order = completions;
      completions++;
    end else begin
      expect_frame.order = order;
    end
    expect_frame.send   = (verdict != VERDICT_DROP);
    expect_frame.mirror = (verdict == VERDICT_MIRROR);
    if (expect_frame.any_outcome) begin
      open_frames++;
      open_bytes += 64'(expect_frame.data.size());
    end else if (expect_frame.send) begin
      count(CNT_TX_FRAMES);
      count(CNT_TX_BYTES, 64'(expect_frame.data.size()));
      if (expect_frame.mirror) count(CNT_MIRROR_FRAMES);
    end else begin
      count(CNT_DROP_FRAMES);
    end
  endfunction

  // A flow frame whose context read failed: it is untracked and leaves
  // the flow's context as it was, as when the key line can't be read. With
  // deleted set a pass read the key line, so the record is deleted at
  // write-back without a flow-end record (Interface section 11). Later TCP
  // frames outside a handshake are then untracked, and a later UDP frame
  // starts a new flow that is inserted again.
  function hd_ref_expect process_untracked(hd_frame frame, bit deleted = 1'b0);
    hd_ref_expect expect_frame = new();
    string key = ref_parse(frame.data, cfg).key_text;
    if (deleted && flows.exists(key)) begin
      hd_ref_flow flow = flows[key];
      if (flow.record) lost_records++;
      flow.ctx = 1'b0;
      flow.record = 1'b0;
      flow.established = 1'b0;
      flow.dirs[0] = new();
      flow.dirs[1] = new();
    end
    expect_frame.id   = frame.id;
    expect_frame.ts   = longint'(frame.ts);
    expect_frame.data = frame.data;
    expect_frame.flow = ref_parse(frame.data, cfg).key_text;
    expect_frame.note = "context read failed";
    expect_frame.order = completions;
    completions++;
    count(CNT_RX_FRAMES);
    count(CNT_RX_BYTES, 64'(frame.data.size()));
    count(CNT_LOOKUPS);
    count(CNT_UNTRACKED);
    expect_frame.send   = (cfg.untracked_verdict != VERDICT_DROP);
    expect_frame.mirror = (cfg.untracked_verdict == VERDICT_MIRROR);
    if (expect_frame.send) begin
      count(CNT_TX_FRAMES);
      count(CNT_TX_BYTES, 64'(frame.data.size()));
      if (expect_frame.mirror) count(CNT_MIRROR_FRAMES);
    end else begin
      count(CNT_DROP_FRAMES);
    end
    expects.push_back(expect_frame);
    return expect_frame;
  endfunction

  function hd_verdict_e flow_frame(hd_ref_desc desc, hd_ref_expect expect_frame);
    hd_ref_flow flow;
    bit syn = desc.flags[TCP_SYN];
    bit ack = desc.flags[TCP_ACK];
    int dir = int'(desc.dir);

    if (!flows.exists(desc.key_text)) begin
      flows[desc.key_text] = new(desc);
      flow_order.push_back(desc.key_text);
    end
    flow = flows[desc.key_text];
    if (age != null) flow = age.before_frame(this, flow, desc, expect_frame.ts);
    seg.place_evictions(this, flow, expect_frame.ts, -1);

    // A frame after the teardown meets the closed cell or no record,
    // depending on residency, so its outcome is left open
    if (flow.closed) begin
      expect_frame.any_outcome = 1'b1;
      expect_frame.note = "after teardown";
      if (flow.established) late_frame(flow, desc, expect_frame.ts);
      return VERDICT_FORWARD;
    end

    // Context lookup
    if (!flow.ctx) begin
      if (desc.is_tcp && !syn) begin
        count(CNT_UNTRACKED);
        expect_frame.note = "untracked";
        return cfg.untracked_verdict;
      end
      flow.ctx = 1'b1;
      flow.state = FLOW_NEW;
      flow.verdict = VERDICT_FORWARD;
      flow.created = expect_frame.ts;
      flow.load = load_number;
      if (!desc.is_tcp) begin
        flow.dirs[0].isn = 32'hFFFF_FFFF;
        flow.dirs[1].isn = 32'hFFFF_FFFF;
      end
    end

    if (flow.parked && retry_before.exists(expect_frame.id)) flow.parked = 1'b0;

    if (flow.load != load_number) begin
      flow.dirs[0].astate = 0;
      flow.dirs[1].astate = 0;
      flow.load = load_number;
    end

    if (!desc.is_tcp) begin
      return udp_frame(flow, desc, expect_frame);
    end
    return tcp_frame(flow, desc, expect_frame, syn, ack, dir);
  endfunction

  function hd_verdict_e udp_frame(hd_ref_flow flow, hd_ref_desc desc, hd_ref_expect expect_frame);
    hd_ref_dir side = flow.dirs[desc.dir];
    flow.state = FLOW_UDP;
    flow.established = 1'b1;
    flow.record = 1'b1;
    side.packets++;
    side.bytes += 40'(desc.payload_len);
    scan(flow, int'(desc.dir), desc.payload, 0, side.offset_of(side.next_seq), expect_frame.ts);
    side.advance(desc.payload_len);
    flow.last_time = expect_frame.ts;
    return flow.verdict;
  endfunction

  function hd_verdict_e tcp_frame(hd_ref_flow flow, hd_ref_desc desc, hd_ref_expect expect_frame,
                                  bit syn, bit ack, int dir);
    hd_ref_dir side = flow.dirs[dir];
    hd_ref_dir other = flow.dirs[1-dir];
    bit fin = desc.flags[TCP_FIN];
    bit rst = desc.flags[TCP_RST];
    int length = desc.payload_len;
    bit refused = 1'b0;
    bit stripped = 1'b0;
    hd_verdict_e frame_verdict;
    bit [31:0] packets_before;
    bit [39:0] bytes_before;
    bit [7:0] flags_before;
    longint last_time_before;

    // Window check against the direction's scan point and edge
    if (cfg.window_check && side.isn_valid && other.isn_valid) begin
      bit [31:0] seq_end = desc.seq + 32'(length);
      if (seq_diff(
              desc.seq, side.next_seq - 32'h4000_0000
          ) < 0 || seq_diff(
              seq_end, side.window_edge
          ) > 0) begin
        count(CNT_OUT_OF_WINDOW);
        expect_frame.note = "out of window";
        return VERDICT_DROP;
      end
    end

    // A SYN-ACK whose acknowledgement is not the initiator's ISN plus one
    // can't answer the SYN that the block forwarded, whose payload was
    // removed, so it is dropped and changes nothing
    if (syn && ack && other.isn_valid && (flow.state == FLOW_NEW || handshake(flow)) &&
        dir != flow.initiator && desc.ack != other.isn + 1) begin
      add_alert(flow, hd_alert_e'(REF_ALERT_SYNACK_ACK), dir, desc.seq, 32'(length));
      count_index(INDEX_SYNACK_DROPS);
      expect_frame.note = "SYN-ACK acknowledges past the ISN plus one";
      return VERDICT_DROP;
    end

    // Retained copy, only when a test creates it. A stripped segment
    // changes nothing of its own direction, and its acknowledgement moves
    // the other direction's point only once the frame goes on.
    if (retain != null) begin
      if (!retain.admit(this, flow, desc, expect_frame)) return VERDICT_DROP;
      stripped = retain.stripped;
    end

    // A SYN or SYN-ACK dropped for its payload is dropped whole, and like
    // every other dropped segment it changes no state
    if (syn && length > 0 && cfg.syn_data_verdict == VERDICT_DROP) begin
      add_alert(flow, ALERT_SYN_DATA, dir, desc.seq, 32'(length));
      count_index(INDEX_SYN_DATA);
      expect_frame.note = "SYN payload, frame dropped";
      if (retain != null) retain.cancel();
      return VERDICT_DROP;
    end

    // A SYN payload never leaves the block, so its bytes are not counted
    packets_before = side.packets;
    bytes_before = side.bytes;
    flags_before = side.tcp_flags;
    last_time_before = flow.last_time;
    if (!stripped) begin
      side.packets++;
      if (!syn) side.bytes += 40'(length);
      side.tcp_flags |= desc.flags;
    end

    // An RST off its direction's scan point is passed on and changes only
    // the counts above, not even the last time
    if (rst && !syn && desc.seq != side.next_seq) begin
      expect_frame.note = "RST off the scan point";
      if (retain != null) retain.commit();
      return flow.verdict;
    end

    flow.last_time = expect_frame.ts;
    frame_verdict  = flow.verdict;

    // Window scale of the direction's own handshake segment
    if (syn && desc.wscale >= 0) begin
      side.wscale = 4'(desc.wscale);
      side.wscale_seen = 1'b1;
    end

    if (syn) begin
      // Handshake: the SYN or SYN-ACK sets the direction's ISN, and a
      // SYN-ACK of the handshake that acknowledges the initiator's ISN plus
      // one with another ISN sets the responder's ISN again. A repeat with
      // the ISN held keeps the scan point, so its bytes are not scanned twice.
      bit retake = ack && handshake(flow) && dir != flow.initiator && other.isn_valid &&
          desc.ack == other.isn + 1 && desc.seq != side.isn;
      if (side.isn_valid && retake) begin
        side.isn = desc.seq;
        side.next_seq = desc.seq + 1;
        side.wrap = '0;
      end
      if (!side.isn_valid) begin
        side.isn = desc.seq;
        side.next_seq = desc.seq + 1;
        side.isn_valid = 1'b1;
        if (flow.state == FLOW_NEW) begin
          flow.state = ack ? FLOW_SYN_RCVD : FLOW_SYN_SENT;
          flow.initiator = ack ? 1 - dir : dir;
        end else if (flow.state == FLOW_SYN_SENT && ack) begin
          flow.state = FLOW_SYN_RCVD;
        end
      end

      // A SYN-ACK without the SYN's context gives the initiator's ISN by its
      // acknowledgement. The initiator's scale is unknown and taken as 14
      // when the SYN-ACK carries the option, so the responder's data is never
      // dropped for a window the initiator has really opened.
      if (ack && !other.isn_valid) begin
        other.isn = desc.ack - 1;
        other.next_seq = desc.ack;
        other.isn_valid = 1'b1;
        if (desc.wscale >= 0) begin
          other.wscale = 4'd14;
          other.wscale_seen = 1'b1;
        end
      end
      // The payload is neither scanned nor retained. The frame leaves with
      // it removed or is dropped, by SYN_DATA_VERDICT.
      if (length > 0) begin
        add_alert(flow, ALERT_SYN_DATA, dir, desc.seq, 32'(length));
        count_index(INDEX_SYN_DATA);
        frame_verdict = cfg.syn_data_verdict;
        if (frame_verdict != VERDICT_DROP) begin
          expect_frame.data = ref_strip_payload(expect_frame.data);
          expect_frame.note = "SYN payload removed";
        end
      end
    end else if (stripped) begin
      frame_verdict = flow.verdict;
    end else begin
      if (flow.state == FLOW_SYN_RCVD && ack && dir == flow.initiator &&
          desc.ack == other.isn + 1 && desc.seq == side.isn + 1) begin
        flow.state = FLOW_ESTABLISHED;
        flow.established = 1'b1;
        flow.record = 1'b1;
      end

      if (rst) begin
        side.rst_seen = 1'b1;
        flow.state = FLOW_CLOSED;
        flow.end_reason = END_RST;
      end else if (side.isn_valid && (length > 0 || (fin && seq_diff(desc.seq, side.next_seq) > 0)))
          begin
        bit [31:0] seq_end = desc.seq + 32'(length);
        if (length > 0 && seq_diff(desc.seq, side.next_seq) <= 0 &&
            seq_diff(seq_end, side.next_seq) > 0) begin
          // In order: compared with the held frames it overlaps, then
          // scanned, and the runs it reaches are read back behind it
          if (seg.compare(this, flow, dir, desc)) begin
            int first = int'(side.next_seq - desc.seq);
            scan(flow, dir, desc.payload, first, side.offset_of(side.next_seq), expect_frame.ts);
            side.advance(int'(seq_end - side.next_seq));
            seg.advance(this, flow, dir);
          end else begin
            refused = 1'b1;
            expect_frame.note = "conflict with held bytes";
          end
        end else if (length > 0 && seq_diff(seq_end, side.next_seq) <= 0) begin
          count(CNT_RETRANSMIT);
          expect_frame.note = "retransmission";
        end else if (handshake(flow)) begin
          count_index(INDEX_EARLY_DATA_DROPS);
          expect_frame.note = "above the scan point before ESTABLISHED";
          refused = 1'b1;
        end else if (still_parked(flow, expect_frame.id)) begin
          count_index(INDEX_PARKED_DROPS);
          parked_drops++;
          expect_frame.note = "above the scan point of a parked context";
          refused = 1'b1;
        end else if (!seg.hold(this, flow, dir, desc, expect_frame)) begin
          refused = 1'b1;
        end
      end

      // A refused or conflicting segment changes no state, counts included
      if (refused) begin
        if (retain != null) retain.cancel();
        side.packets = packets_before;
        side.bytes = bytes_before;
        side.tcp_flags = flags_before;
        flow.last_time = last_time_before;
        return VERDICT_DROP;
      end

      if (fin && side.isn_valid && desc.seq + 32'(length) == side.next_seq && !side.fin_seen) begin
        side.fin_seen = 1'b1;
        side.fin_seq  = side.next_seq;
        side.next_seq += 1;
      end
      frame_verdict = flow.verdict;
    end

    if (retain != null) retain.commit();

    // Acknowledgement of the other direction's FIN and its window edge
    if (ack) begin
      if (other.fin_seen && !other.fin_acked && seq_diff(desc.ack, other.fin_seq + 1) >= 0) begin
        other.fin_acked = 1'b1;
      end
      // A SYN-ACK's window is kept divided by its own scale, rounded up,
      // because later edges shift the stored window by that scale
      if (syn && desc.wscale > 0) begin
        other.window = 16'((32'(desc.window) + (32'd1 << desc.wscale) - 1) >> desc.wscale);
      end else begin
        other.window = desc.window;
      end
      other.window_edge = desc.ack + (32'(desc.window) << ((!syn && side.wscale_seen &&
                                                            other.wscale_seen) ? side.wscale : 0));
    end

    // Teardown by FIN
    if (flow.state inside {FLOW_ESTABLISHED, FLOW_FIN_WAIT, FLOW_CLOSING}) begin
      if (side.fin_seen && other.fin_seen) begin
        flow.state = (side.fin_acked && other.fin_acked) ? FLOW_CLOSED : FLOW_CLOSING;
        if (flow.state == FLOW_CLOSED) flow.end_reason = END_FIN;
      end else if (side.fin_seen || other.fin_seen) begin
        flow.state = FLOW_FIN_WAIT;
      end
    end

    // Held frames are read back before the teardown's own frame completes
    if (flow.state == FLOW_CLOSED) begin
      if (seg.holding(flow)) begin
        seg.teardown(this, flow, -1);
        frame_verdict = flow.verdict;
      end
      flow.closed = 1'b1;
      flow.dirs[0].take_end_bytes();
      flow.dirs[1].take_end_bytes();
      if (flow.established) add_flow_end(flow);
      flow.record = 1'b0;
      flow.ctx = 1'b0;
    end
    return frame_verdict;
  endfunction

  // ---------------------------------------------------------------------------
  // Flow table expectations
  // ---------------------------------------------------------------------------

  // Records written into HBM by the testbench were never inserted by the
  // block, so they count in neither bound of INSERTS
  function longint unsigned live_records();
    longint unsigned total = 0;
    foreach (flows[k]) if (flows[k].record && !flows[k].preloaded) total++;
    return total;
  endfunction

  // TCP flows inserted by the block that the model did not refuse
  function longint unsigned traceless_refusals();
    longint unsigned total = 0;
    foreach (flows[k]) begin
      if (flows[k].desc.is_tcp && flows[k].established && !flows[k].preloaded &&
          !flows[k].refused_once) begin
        total++;
      end
    end
    return total;
  endfunction

  // Refusals that the output can't show, each with its retry's lookup
  function longint unsigned open_refusals();
    return (traceless_open ? traceless_refusals() : 0) + longint'(retry_fulls);
  endfunction

  // Lookups that the output can't show: retries of open refusals and the
  // eviction tasks of victims that their teardown released first
  function longint unsigned open_lookups();
    return open_refusals() + longint'(seg.race_releases);
  endfunction

  // A record deleted after a failed read counts as an insert of its own
  function longint unsigned established_flows();
    longint unsigned total = lost_records;
    foreach (flows[k]) if (flows[k].established && !flows[k].preloaded) total++;
    return total;
  endfunction

  function hd_ref_flow flow_of(bytes_t frame);
    hd_ref_desc desc = ref_parse(frame, cfg);
    if (desc.err != ERR_NONE || !flows.exists(desc.key_text)) return null;
    return flows[desc.key_text];
  endfunction

  // ---------------------------------------------------------------------------
  // Refused inserts
  // ---------------------------------------------------------------------------

  // A context that the next write-back would insert
  function bit insertable(hd_ref_flow flow);
    return flow.ctx && flow.record && !flow.closed && !flow.preloaded && !flow.refused_once;
  endfunction

  // The write-back after frame id found the insert queue full, or with
  // no_place no free slot, which alone writes a table-full record. The cell
  // of a holding TCP flow then releases its held frames in order, with one
  // event of reason 3, as a teardown does.
  // A refused TCP context is parked whole in the half-open table and its
  // insert retried, so its record appears in the end as if never refused,
  // and it drops its segments above the scan point until the retry. A
  // refused UDP flow keeps no record, and its next frame starts it again.
  // A TCP flow that finds no place ends untracked and releases its retained
  // spans.
  function void refuse_insert(string key, int id, bit no_place = 1'b0);
    hd_ref_flow flow = flows[key];
    if (!insertable(flow)) begin
      refusal_errors.push_back($sformatf(
                               "refused insert after frame %0d of flow %08x, which has no insert then (%s)",
                               id,
                               flow.desc.flow_id,
                               flow.state.name()
                               ));
      return;
    end
    if (no_place) begin
      hd_event_t event_record = '0;
      event_record.hdr.kind = EVENT_TABLE_FULL;
      event_record.hdr.flow_id = flow.desc.flow_id;
      events.push_back(event_record);
      fulls++;
      count(CNT_TABLE_FULL);
      if (full_at_retry.exists(key)) retry_fulls++;
    end else begin
      refusals++;
      count(CNT_REFUSED_INSERTS);
    end
    if (flow.desc.is_tcp) seg.teardown(this, flow, -1);
    if (flow.desc.is_tcp && !no_place) begin
      flow.parked = 1'b1;
      flow.refused_once = 1'b1;
      // Its retry task takes the cell through the directory like a frame
      count(CNT_LOOKUPS);
      return;
    end
    flow.record = 1'b0;
    if (flow.desc.is_tcp) begin
      flow.ctx = 1'b0;
      flow.refused_once = 1'b1;
      if (retain != null) retain.forget(flow);
      return;
    end
    flow.established = 1'b0;
    flow.ctx = 1'b0;
    flow.state = FLOW_NEW;
    flow.verdict = VERDICT_FORWARD;
    flow.dirs[0] = new();
    flow.dirs[1] = new();
  endfunction

  // Frames that the model sends, for a test that makes the block's output
  // from a model of its own
  function void parked_by_output(bit sent[int]);
    use_output = 1'b1;
    sent_ids = sent;
  endfunction

  // A flow whose record is in the table before the first frame. Every model
  // spawned from this one starts it again from the same state.
  function void seed(hd_ref_flow flow);
    string key = flow.desc.key_text;
    if (flows.exists(key)) return;
    seeds[key] = flow.copy();
    seed_order.push_back(key);
    flows[key] = flow;
    flow_order.push_back(key);
  endfunction

  // A model with this one's settings, its seeded flows and no frames, for a
  // rerun with other decisions of the block
  function hd_ref_model spawn();
    hd_ref_model copy = new(cfg, automaton);
    foreach (seed_order[i]) copy.seed(seeds[seed_order[i]].copy());
    copy.load_number = load_number;
    if (age != null) begin
      copy.age = new(age.tick_ns);
      copy.age.timeout_est = age.timeout_est;
      copy.age.timeout_closing = age.timeout_closing;
      copy.age.timeout_closed = age.timeout_closed;
      copy.age.timeout_udp = age.timeout_udp;
      copy.age.slack_ns = age.slack_ns;
    end
    if (retain != null) begin
      copy.retain = new(retain.window_pages, retain.store_pages + 1);
      copy.retain.age_units = retain.age_units;
      copy.retain.tick_ns = retain.tick_ns;
      copy.retain.slack_ns = retain.slack_ns;
      copy.retain.busy_open = retain.busy_open;
    end
    copy.full_at_retry = full_at_retry;
    copy.traceless_open = traceless_open;
    copy.park_refusals_open = park_refusals_open;
    copy.retry_before = retry_before;
    copy.seg.refusals_open = seg.refusals_open;
    copy.seg.refused_ids = seg.refused_ids;
    copy.seg.pending = seg.pending;
    copy.share_drops = share_drops;
    copy.seg.evict_times = seg.evict_times;
    copy.seg.teardown_races = seg.teardown_races;
    return copy;
  endfunction
endclass
