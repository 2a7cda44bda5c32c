// =============================================================================
// hd_ref_retain.svh: retained copy of forwarded TCP payload
// =============================================================================

// -----------------------------------------------------------------------------
// Settings, counters and records
// -----------------------------------------------------------------------------

localparam int RETAIN_PAGE_SHIFT   = 12;
localparam int RETAIN_PAGE_BYTES   = 4096;
localparam int RETAIN_WINDOW_MAX   = 255;
localparam int RETAIN_AGE_TICKS    = 16;
localparam bit [7:0] RELEASE_AGE   = 8'd1;

// Counter indices of the retained copy, kept apart from the design's
// package so that the model does not take its numbering from the RTL
localparam int INDEX_RETAIN_WINDOW_DROPS = 48;
localparam int INDEX_RETAIN_FULL_DROPS   = 49;
localparam int INDEX_RETAIN_BUSY_DROPS   = 50;
localparam int INDEX_ACK_AHEAD_DROPS     = 51;
localparam int INDEX_STRIPPED            = 52;
localparam int INDEX_RETAIN_CONFLICTS    = 53;
localparam int INDEX_RETAIN_RELEASES     = 54;
localparam int INDEX_RETAIN_SLIDES       = 55;
localparam int RETAIN_COUNTERS           = 8;

typedef enum int {
  RETAIN_PASS,
  RETAIN_STRIP,
  RETAIN_CONFLICT,
  RETAIN_ACK_AHEAD,
  RETAIN_WINDOW_FULL,
  RETAIN_NO_PAGE,
  RETAIN_BUSY
} hd_ref_retain_e;

// Pages of 4,096 sequence numbers touched by [first, last)
function automatic int retain_pages(bit [31:0] first, bit [31:0] last);
  bit [19:0] span_pages;
  if (first == last) return 0;
  span_pages = 20'((last - 1) >> RETAIN_PAGE_SHIFT) - 20'(first >> RETAIN_PAGE_SHIFT);
  return int'(span_pages) + 1;
endfunction

// One direction's span from its acknowledgement point to the end of its
// retained bytes, with the bytes by stream offset
class hd_ref_span;
  hd_ref_flow        flow;
  int                dir;
  bit         [31:0] isn;
  bit         [63:0] ack_off;
  bit         [63:0] end_off;
  bit         [ 7:0] data[bit  [63:0]];
  longint            since;
  int                releases;

  function new(hd_ref_flow owner, int side, bit [31:0] first_isn, bit [63:0] start);
    flow = owner;
    dir = side;
    isn = first_isn;
    ack_off = start;
    end_off = start;
    since = -1;
  endfunction

  function bit [31:0] seq_of(bit [63:0] offset);
    return isn + 1 + offset[31:0];
  endfunction

  function bit empty();
    return ack_off >= end_off;
  endfunction

  function int pages();
    return empty() ? 0 : retain_pages(seq_of(ack_off), seq_of(end_off));
  endfunction
endclass

// -----------------------------------------------------------------------------
// Retained store
// -----------------------------------------------------------------------------

class hd_ref_retain;
  int unsigned     window_pages;
  longint unsigned store_pages;
  int unsigned     age_units;
  longint unsigned tick_ns;
  longint unsigned slack_ns;
  longint unsigned pages_used;
  longint unsigned peak_pages;
  hd_ref_span      spans[string];
  longint unsigned counters      [RETAIN_COUNTERS];
  longint unsigned compared;
  int              outcome[int];
  int              open_frames;
  string           open_text     [              $];
  string           errors        [              $];
  string           notes         [              $];
  longint          last_now;

  // Whether 16 comparisons are in progress when a segment reaches the
  // store's decision depends on the engines' and the memory's timing, which
  // the model does not follow. Where a test sets busy_open, a compared
  // segment whose bytes equal the copy and that the block did not send
  // (the model's sent_ids) was answered BUSY.
  bit              busy_open;

  // Frames whose comparison meets an HBM read error, by ID, as the test
  // injected it. Such a frame goes on as if equal, with a gap alert.
  bit              read_errors[int];

  // Outcome of the frame in progress, applied by commit or undone by cancel
  bit              stripped;
  hd_ref_span      append_span;
  bit [63:0]       append_from;
  bit [63:0]       append_end;
  longint          append_since;
  bit              ack_due;
  hd_ref_flow      ack_flow;
  int              ack_dir;
  bit [31:0]       ack_seq;

  // The store's usable pages exclude page 0
  function new(int unsigned window = RETAIN_WINDOW_MAX, longint unsigned pages = 64'd1 << 20);
    window_pages = (window == 0) ? 1 : window;
    store_pages  = pages - 1;
    slack_ns     = 3000;
  endfunction

  function void count(int index);
    counters[index-INDEX_RETAIN_WINDOW_DROPS]++;
  endfunction

  function longint unsigned counter(int index);
    return counters[index-INDEX_RETAIN_WINDOW_DROPS];
  endfunction

  static function string span_key(hd_ref_flow flow, int dir);
    return $sformatf("%s/%0d", flow.desc.key_text, dir);
  endfunction

  // A span starts empty at the direction's scan point. One left by an
  // earlier flow of the same key was freed with its record.
  function hd_ref_span span_of(hd_ref_flow flow, int dir);
    string key = span_key(flow, dir);
    if (spans.exists(key) && spans[key].flow != flow) begin
      pages_used -= longint'(spans[key].pages());
      spans.delete(key);
    end
    if (!spans.exists(key)) begin
      hd_ref_dir side = flow.dirs[dir];
      spans[key] = new(flow, dir, side.isn, side.offset_of(side.next_seq));
    end
    return spans[key];
  endfunction

  // The span runs from the acknowledgement point to the scan point. When
  // the scan point passed bytes that were not retained (a skipped range, a
  // read-back frame that found no page), the span is emptied at it, so those
  // bytes are later stripped.
  function hd_ref_span live_span(hd_ref_flow flow, int dir);
    hd_ref_dir side = flow.dirs[dir];
    hd_ref_span span = span_of(flow, dir);
    bit [63:0] data_end = side.offset_of(side.next_seq) - 64'(side.fin_seen);
    if (side.isn_valid && span.end_off < data_end) begin
      drop_below(span, span.end_off);
      span.ack_off = data_end;
      span.end_off = data_end;
      span.since = -1;
    end
    return span;
  endfunction

  // ---------------------------------------------------------------------------
  // Span updates
  // ---------------------------------------------------------------------------

  function void drop_below(hd_ref_span span, bit [63:0] new_ack);
    int had = span.pages();
    bit [63:0] gone[$];
    span.ack_off = new_ack;
    pages_used -= longint'(had - span.pages());
    foreach (span.data[offset]) if (offset < new_ack) gone.push_back(offset);
    foreach (gone[k]) span.data.delete(gone[k]);
  endfunction

  // The point only moves forward and never past the retained bytes
  function void move_ack(hd_ref_span span, bit [31:0] ack, longint now);
    int ahead = int'(seq_diff(ack, span.seq_of(span.ack_off)));
    bit [63:0] new_ack;
    if (ahead <= 0) return;
    new_ack = span.ack_off + 64'(ahead);
    if (new_ack > span.end_off) new_ack = span.end_off;
    if (new_ack == span.ack_off) return;
    drop_below(span, new_ack);
    span.since = span.empty() ? -1 : now;
  endfunction

  function void append(hd_ref_span span, bytes_t payload, int first, bit [63:0] at, longint now);
    int had = span.pages();
    for (int i = first; i < payload.size(); i++) span.data[at+64'(i-first)] = payload[i];
    if (span.empty()) span.since = now;
    span.end_off = at + 64'(payload.size() - first);
    pages_used += longint'(span.pages() - had);
    if (pages_used > peak_pages) peak_pages = pages_used;
  endfunction

  // Pages that the span would hold with its end at end_seq, and whether
  // the store has them
  function int pages_with(hd_ref_span span, bit [31:0] end_seq);
    return retain_pages(span.seq_of(span.ack_off), end_seq);
  endfunction

  function bit pages_free(hd_ref_span span, int touched);
    return pages_used + longint'(touched - span.pages()) <= store_pages;
  endfunction

  // Both spans of a flow that became untracked are freed without a record
  function void forget(hd_ref_flow flow);
    for (int dir = 0; dir < 2; dir++) begin
      string key = span_key(flow, dir);
      if (!spans.exists(key) || spans[key].flow != flow) continue;
      pages_used -= longint'(spans[key].pages());
      spans.delete(key);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Release by age
  // ---------------------------------------------------------------------------

  // The age is kept in units of 16 ticks, so a release may come up to 16
  // ticks early, and the wheel may visit one tick and the slack late
  function longint unsigned earliest(hd_ref_span span);
    return longint'(span.since) + (RETAIN_AGE_TICKS * age_units - RETAIN_AGE_TICKS) * tick_ns;
  endfunction

  function longint unsigned latest(hd_ref_span span);
    return longint'(span.since) + (RETAIN_AGE_TICKS * age_units + 1) * tick_ns + slack_ns;
  endfunction

  // 0 held at time now, 1 released before it, 2 either
  function int age_status(hd_ref_span span, longint unsigned now);
    if (age_units == 0 || tick_ns == 0 || span.empty() || span.since < 0) return 0;
    if (now < earliest(span)) return 0;
    if (now >= latest(span)) return 1;
    return 2;
  endfunction

  function void release_span(hd_ref_model model, hd_ref_span span);
    hd_event_t event_record = '0;
    event_record.hdr.kind = hd_event_type_e'(EVENT_RELEASE);
    event_record.hdr.reason = RELEASE_AGE;
    event_record.hdr.flags = 16'(span.dir);
    event_record.hdr.flow_id = span.flow.desc.flow_id;
    event_record.body[31:0] = span.seq_of(span.ack_off);
    event_record.body[63:32] = span.flow.dirs[span.dir].next_seq;
    event_record.body[79:64] = 16'(span.pages());
    model.events.push_back(event_record);
    count(INDEX_RETAIN_RELEASES);
    drop_below(span, span.end_off);
    span.since = -1;
    span.releases++;
  endfunction

  // Every span due by time now is released, in any flow, because a release
  // frees pages that other flows' appends may take. A flow that ended lost
  // its spans with its record, without a release record.
  function void age_sweep(hd_ref_model model, longint unsigned now, string what);
    string gone[$];
    foreach (spans[key]) begin
      hd_ref_span span = spans[key];
      if (span.flow.closed) begin
        pages_used -= longint'(span.pages());
        gone.push_back(key);
        continue;
      end
      case (age_status(
          span, now
      ))
        1: release_span(model, span);
        2: begin
          open_frames++;
          open_text.push_back($sformatf(
                              "flow %08x dir %0d: %s at %0d, release due %0d to %0d",
                              span.flow.desc.flow_id,
                              span.dir,
                              what,
                              now,
                              earliest(
                                  span
                              ),
                              latest(
                                  span
                              )
                              ));
        end
        default: ;
      endcase
    end
    foreach (gone[k]) spans.delete(gone[k]);
  endfunction

  function void finish(hd_ref_model model, longint unsigned now);
    age_sweep(model, now, "end of run");
  endfunction

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------

  // Decides a TCP frame after the window check and before the sequencer.
  // Returns 0 for a frame dropped with no state change, 1 for one that goes
  // on, its expected egress bytes stripped where the rules say so. An
  // in-order segment's bytes are appended here, before the held frames that
  // it reaches are read back, and cancel takes them out again when the
  // segment store refuses the segment.
  function bit admit(hd_ref_model model, hd_ref_flow flow, hd_ref_desc desc,
                     hd_ref_expect expect_frame);
    int dir = int'(desc.dir);
    hd_ref_dir side = flow.dirs[dir];
    hd_ref_dir other = flow.dirs[1-dir];
    longint now = longint'(expect_frame.ts);
    hd_ref_retain_e result = RETAIN_PASS;
    int gap_length = 0;

    stripped = 1'b0;
    append_span = null;
    ack_due = 1'b0;
    last_now = now;
    age_sweep(model, now, "frame");

    // Acknowledgement of bytes never forwarded
    if (desc.flags[TCP_ACK] && other.isn_valid && seq_diff(desc.ack, other.next_seq) > 0) begin
      result = RETAIN_ACK_AHEAD;
    end

    // Bytes below the scan point
    if (result == RETAIN_PASS && side.isn_valid && !desc.flags[TCP_SYN] &&
        !desc.flags[TCP_RST] && desc.payload_len > 0) begin
      hd_ref_span span = live_span(flow, dir);
      bit [31:0] seq_end = desc.seq + 32'(desc.payload_len);
      bit [31:0] ack_point = span.seq_of(span.ack_off);
      if (seq_diff(desc.seq, side.next_seq) < 0) begin
        if (desc.payload_len == 1 && desc.seq == side.next_seq - 1) begin
          result = RETAIN_STRIP;
        end else if (seq_diff(desc.seq, ack_point) < 0) begin
          result = RETAIN_STRIP;
        end else begin
          bit [63:0] seq_off = side.offset_of(desc.seq);
          int last = (seq_diff(seq_end, side.next_seq) < 0) ? desc.payload_len :
              int'(side.next_seq - desc.seq);
          compared++;
          if (read_errors.exists(expect_frame.id)) gap_length = last;
          for (int i = 0; i < last && gap_length == 0; i++) begin
            bit [63:0] offset = seq_off + 64'(i);
            if (!span.data.exists(offset)) begin
              errors.push_back($sformatf(
                               "flow %08x dir %0d: the model compared byte %0d, which it does not hold",
                               flow.desc.flow_id,
                               dir,
                               offset
                               ));
              result = RETAIN_CONFLICT;
              break;
            end
            if (span.data[offset] != desc.payload[i]) result = RETAIN_CONFLICT;
          end
          if (result == RETAIN_PASS && busy_open && model.use_output &&
              !model.sent_ids.exists(expect_frame.id)) begin
            result = RETAIN_BUSY;
          end
        end
      end

      // An in-order segment appends its bytes from the scan point on
      if (result == RETAIN_PASS && seq_diff(desc.seq, side.next_seq) <= 0 &&
          seq_diff(seq_end, side.next_seq) > 0 &&
          !(hd_ref_model::handshake(flow) && !hd_ref_model::completes(flow, desc))) begin
        int first = int'(side.next_seq - desc.seq);
        int touched = pages_with(span, seq_end);
        if (touched > int'(window_pages)) begin
          result = RETAIN_WINDOW_FULL;
        end else if (!pages_free(span, touched)) begin
          result = RETAIN_NO_PAGE;
        end else begin
          append_span  = span;
          append_from  = span.end_off;
          append_since = span.since;
          append(span, desc.payload, first, side.offset_of(side.next_seq), now);
          append_end = span.end_off;
        end
      end
    end

    // A gap alert gives only the compared bytes below the scan point, where
    // a conflict alert gives the whole payload (Hiddenite-DPI Architecture,
    // section 7.1)
    if (gap_length != 0 && result != RETAIN_BUSY) begin
      model.add_alert(flow, ALERT_GAP, dir, desc.seq, 32'(gap_length));
      model.count(CNT_MEM_ERRORS);
    end

    outcome[expect_frame.id] = int'(result);
    case (result)
      RETAIN_ACK_AHEAD: begin
        count(INDEX_ACK_AHEAD_DROPS);
        expect_frame.note = "acknowledgement above the other direction's scan point";
        return 1'b0;
      end
      RETAIN_CONFLICT: begin
        count(INDEX_RETAIN_CONFLICTS);
        model.add_alert(flow, ALERT_CONFLICT, dir, desc.seq, 32'(desc.payload_len));
        expect_frame.note = "differs from the retained copy";
        return 1'b0;
      end
      RETAIN_WINDOW_FULL: begin
        count(INDEX_RETAIN_WINDOW_DROPS);
        expect_frame.note = "span past RETAIN_WINDOW";
        return 1'b0;
      end
      RETAIN_NO_PAGE: begin
        count(INDEX_RETAIN_FULL_DROPS);
        expect_frame.note = "no free retained page";
        return 1'b0;
      end
      RETAIN_BUSY: begin
        count(INDEX_RETAIN_BUSY_DROPS);
        expect_frame.note = "16 comparisons in progress";
        return 1'b0;
      end
      RETAIN_STRIP: begin
        count(INDEX_STRIPPED);
        stripped = 1'b1;
        expect_frame.data = ref_strip_payload(expect_frame.data);
        expect_frame.note = "payload stripped";
      end
      default: ;
    endcase

    if (desc.flags[TCP_ACK] && other.isn_valid && !desc.flags[TCP_SYN]) begin
      ack_due  = 1'b1;
      ack_flow = flow;
      ack_dir  = 1 - dir;
      ack_seq  = desc.ack;
    end
    return 1'b1;
  endfunction

  // The frame goes on, whole, stripped or held, so its acknowledgement
  // moves the other direction's point
  function void commit();
    if (ack_due) move_ack(live_span(ack_flow, ack_dir), ack_seq, last_now);
    ack_due = 1'b0;
    append_span = null;
  endfunction

  // The segment store dropped the frame after its append
  function void cancel();
    if (append_span != null) begin
      hd_ref_span span = append_span;
      int had = span.pages();
      for (bit [63:0] offset = append_from; offset < append_end; offset++) begin
        span.data.delete(offset);
      end
      span.end_off = append_from;
      span.since = append_since;
      pages_used -= longint'(had - span.pages());
    end
    ack_due = 1'b0;
    append_span = null;
  endfunction

  // A held frame is retained when the lane delivers it, from the scan point
  // on. When it would pass RETAIN_WINDOW, the acknowledgement point first
  // moves up by whole pages until it fits.
  function void deliver_held(hd_ref_flow flow, int dir, bytes_t payload, int first);
    hd_ref_dir side = flow.dirs[dir];
    hd_ref_span span;
    bit [31:0] seq_end;
    int touched;
    if (first >= payload.size() || !side.isn_valid) return;
    span = live_span(flow, dir);
    seq_end = side.next_seq + 32'(payload.size() - first);
    touched = pages_with(span, seq_end);
    if (touched > int'(window_pages)) begin
      bit [63:0] scan_off = side.offset_of(side.next_seq);
      bit [63:0] new_ack = span.ack_off + 64'(RETAIN_PAGE_BYTES * (touched - int'(window_pages)));
      if (new_ack > scan_off) new_ack = scan_off;
      if (new_ack > span.end_off) new_ack = span.end_off;
      drop_below(span, new_ack);
      span.since = last_now;
      count(INDEX_RETAIN_SLIDES);
      touched = pages_with(span, seq_end);
    end

    // Bytes that are not retained empty the span at the next frame
    if (touched > int'(window_pages) || !pages_free(span, touched)) begin
      notes.push_back($sformatf(
                      "flow %08x dir %0d: read-back frame of %0d bytes delivered unretained",
                      flow.desc.flow_id,
                      dir,
                      payload.size() - first
                      ));
      return;
    end
    append(span, payload, first, side.offset_of(side.next_seq), last_now);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Payload removal
// -----------------------------------------------------------------------------

// Ethernet, tags, IP and TCP headers of a frame, its payload removed, the IP
// length and both checksums rewritten and the frame padded to 60 bytes
function automatic bytes_t ref_strip_payload(bytes_t frame);
  bytes_t out;
  int ip = 12;
  int l4;
  int l4_len;
  bit ipv6;
  bit [31:0] sum;
  while (get16(frame, ip) == 16'h8100 || get16(frame, ip) == 16'h88A8) ip += 4;
  ipv6 = (get16(frame, ip) == 16'h86DD);
  ip += 2;
  if (ipv6) begin
    int next = int'(frame[ip+6]);
    l4 = ip + 40;
    while (next != 6) begin
      next = int'(frame[l4]);
      l4 += 8 * (int'(frame[l4+1]) + 1);
    end
  end else begin
    l4 = ip + 4 * int'(frame[ip][3:0]);
  end
  l4_len = 4 * int'(frame[l4+12][7:4]);
  for (int i = 0; i < l4 + l4_len; i++) out.push_back(frame[i]);
  if (ipv6) put16(out, ip + 4, 16'(l4 + l4_len - ip - 40));
  else begin
    put16(out, ip + 2, 16'(l4 + l4_len - ip));
    fix_ip_csum(out, ip);
  end
  put16(out, l4 + 16, 16'h0000);
  sum = pseudo_sum(out, ip, ipv6, 6, l4_len);
  sum = ones_sum(out, l4, l4_len, sum);
  put16(out, l4 + 16, ~sum[15:0]);
  while (out.size() < MIN_FRAME_BYTES) out.push_back(8'h00);
  return out;
endfunction

// -----------------------------------------------------------------------------
// Capture file
// -----------------------------------------------------------------------------

function automatic void put_le32(int fd, bit [31:0] value);
  $fwrite(fd, "%c%c%c%c", value[7:0], value[15:8], value[23:16], value[31:24]);
endfunction

// Classic pcap with the Ethernet link type, one record per frame
function automatic bit ref_write_capture(string path, bytes_t frames[$]);
  int fd = $fopen(path, "wb");
  if (fd == 0) return 1'b0;
  put_le32(fd, 32'hA1B2_C3D4);
  put_le32(fd, 32'h0004_0002);
  put_le32(fd, 32'd0);
  put_le32(fd, 32'd0);
  put_le32(fd, 32'd65535);
  put_le32(fd, 32'd1);
  foreach (frames[f]) begin
    put_le32(fd, 32'(f));
    put_le32(fd, 32'd0);
    put_le32(fd, 32'(frames[f].size()));
    put_le32(fd, 32'(frames[f].size()));
    foreach (frames[f][i]) $fwrite(fd, "%c", frames[f][i]);
  end
  $fclose(fd);
  return 1'b1;
endfunction

// Writes the pairs to path and has dv/tests/check_capture.py check them with
// Scapy. Returns 1 only when the script ran and passed every pair; its
// output lines are returned in report.
function automatic bit ref_check_capture(string path, bytes_t pairs[$], ref string report[$]);
  string result = {path, ".txt"};
  string line;
  int status;
  int fd;
  bit passed = 1'b0;
  report.delete();
  void'($system({"mkdir -p $(dirname ", path, ")"}));
  if (!ref_write_capture(path, pairs)) begin
    report.push_back({"cannot write ", path});
    return 1'b0;
  end
  status = $system({"python3 dv/tests/check_capture.py ", path, " > ", result, " 2>&1"});
  fd = $fopen(result, "r");
  if (fd == 0) begin
    report.push_back({"no output from the capture check in ", result});
    return 1'b0;
  end
  while ($fgets(
      line, fd
  ) != 0) begin
    if (line.len() > 0 && line[line.len()-1] == "\n") line = line.substr(0, line.len() - 2);
    report.push_back(line);
    if (line == $sformatf("PASS %0d pairs", pairs.size() / 2)) passed = 1'b1;
  end
  $fclose(fd);
  return passed && status == 0;
endfunction
