// =============================================================================
// hd_ref_seg.svh: held segments, read-back, overlap and eviction
// =============================================================================

localparam int     SEG_CHUNK_BYTES     = 256;
localparam int     SEG_HOLDER_RUNS     = 8;
localparam longint SEG_FLOW_BYTES      = 1 << 20;
localparam int     SEG_OVERLAP_FRAMES  = 64;
localparam longint SEG_EVICT_WINDOW_NS = 20000;
// Longest time from a victim's choice to the drain that raises its event
localparam longint SEG_TAKE_WINDOW_NS  = 5000;
localparam int     SEG_REASON_EVICT    = 2;
localparam int     SEG_REASON_RELEASE  = 3;

// A flow's chunk count from the arrival of the frame that changed it
typedef struct {
  longint ts;
  int     chunks;
} hd_ref_count_t;

typedef enum int {
  HOLD_HELD,
  HOLD_HOLES,
  HOLD_BYTES,
  HOLD_REFUSED,
  HOLD_UNCHECKED
} hd_ref_hold_e;

// -----------------------------------------------------------------------------
// Held frames and runs
// -----------------------------------------------------------------------------

class hd_ref_held;
  hd_ref_expect        expect_frame;
  int                  dir;
  bit           [31:0] seq;
  bytes_t              payload;
  int                  frame_bytes;
  bit                  fin;

  function int length();
    return payload.size();
  endfunction

  function int chunks();
    return (frame_bytes + SEG_CHUNK_BYTES - 1) / SEG_CHUNK_BYTES;
  endfunction
endclass

// Frames in run order: a frame joins at the front or the back only, so the
// starts never decrease along the list
class hd_ref_run;
  int         dir;
  hd_ref_held frames[$];

  // Offsets relative to the direction's scan point
  function int first_start(bit [31:0] scan_point);
    return int'(seq_diff(frames[0].seq, scan_point));
  endfunction

  function int last_start(bit [31:0] scan_point);
    return int'(seq_diff(frames[$].seq, scan_point));
  endfunction

  function int finish(bit [31:0] scan_point);
    int last = first_start(scan_point);
    foreach (frames[i]) begin
      int frame_end = int'(seq_diff(frames[i].seq, scan_point)) + frames[i].length();
      if (frame_end > last) last = frame_end;
    end
    return last;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Segment store model
// -----------------------------------------------------------------------------

class hd_ref_seg;
  // Frames refused at hold time although the rules held them (SHARE or
  // TABLE, taken from the block's egress)
  bit        refused_ids[int];
  bit        refusals_open;
  int        refusals;

  // Eviction events written by the block, by flow ID, still to be placed,
  // and the times of every eviction at the watermark
  hd_event_t pending[bit            [31:0]][$];
  longint    evict_times[bit [31:0]][$];
  // Chunk counts of every flow over time, and the arrival time of the
  // frame being modelled
  hd_ref_count_t counts[bit [31:0]][$];
  // Largest count of each flow so far, which lets the victim check pass
  // over flows that never held as much as the victim
  int        count_peaks[bit [31:0]];
  longint    now_ns;
  int        evictions_matched;
  int        releases;
  int        peak_chunks;
  // Chunks held by every flow, summed as each flow's count changes
  int        held_chunks;
  int        held_frames;
  string     notes             [$];
  string     errors            [$];
  // Flows whose teardown a test sends right behind the frame that makes
  // them the victim, and the releases of them that the teardown made
  bit        teardown_races[bit [31:0]];
  int        race_releases;
  // States of the flow that an event was tried against, for its report
  string     misses[string][$];

  function int flow_chunks(hd_ref_flow flow);
    int total = 0;
    foreach (flow.runs[r])
    foreach (flow.runs[r].frames[f]) total += flow.runs[r].frames[f].chunks();
    return total;
  endfunction

  function longint flow_bytes(hd_ref_flow flow);
    longint total = 0;
    foreach (flow.runs[r])
    foreach (flow.runs[r].frames[f]) total += longint'(flow.runs[r].frames[f].length());
    return total;
  endfunction

  function bit holding(hd_ref_flow flow);
    return flow.runs.size() > 0;
  endfunction

  function void count_changed(hd_ref_flow flow);
    bit [31:0] flow_id = flow.desc.flow_id;
    hd_ref_count_t entry;
    entry.ts = now_ns;
    entry.chunks = flow_chunks(flow);
    counts[flow_id].push_back(entry);
    if (!count_peaks.exists(flow_id) || entry.chunks > count_peaks[flow_id]) begin
      count_peaks[flow_id] = entry.chunks;
    end
    held_chunks += entry.chunks - flow.held_chunks;
    flow.held_chunks = entry.chunks;
  endfunction

  // The count of a flow at a time, with the time it was reached
  function hd_ref_count_t count_at(bit [31:0] flow_id, longint at);
    hd_ref_count_t found = '{ts: 0, chunks: 0};
    if (!counts.exists(flow_id)) return found;
    foreach (counts[flow_id][i]) if (counts[flow_id][i].ts <= at) found = counts[flow_id][i];
    return found;
  endfunction

  // ---------------------------------------------------------------------------
  // Hold
  // ---------------------------------------------------------------------------

  // A segment above the scan point. Returns 1 when it is held, which keeps
  // the frame's egress open until it is delivered.
  function bit hold(hd_ref_model model, hd_ref_flow flow, int dir, hd_ref_desc desc,
                    hd_ref_expect expect_frame);
    bit [31:0] scan_point = flow.dirs[dir].next_seq;
    int start = int'(seq_diff(desc.seq, scan_point));
    int finish = start + desc.payload_len;
    int touched[$];
    hd_ref_run run;
    hd_ref_held frame = new();

    foreach (flow.runs[r]) begin
      hd_ref_run other = flow.runs[r];
      if (other.dir != dir) continue;
      if (start <= other.finish(scan_point) && finish >= other.first_start(scan_point)) begin
        touched.push_back(r);
      end
    end

    // Overlap the store can't compare one frame at a time
    if (touched.size() > 2) return refuse(model, flow, dir, desc, expect_frame, HOLD_UNCHECKED);
    foreach (touched[t]) begin
      hd_ref_run other = flow.runs[touched[t]];
      bit overlaps = start < other.finish(scan_point) && finish > other.first_start(scan_point);
      if (overlaps && other.frames.size() > SEG_OVERLAP_FRAMES) begin
        return refuse(model, flow, dir, desc, expect_frame, HOLD_UNCHECKED);
      end
    end

    if (touched.size() == 0 && flow.runs.size() == SEG_HOLDER_RUNS) begin
      return refuse(model, flow, dir, desc, expect_frame, HOLD_HOLES);
    end
    if (flow_bytes(flow) + longint'(desc.payload_len) > SEG_FLOW_BYTES) begin
      return refuse(model, flow, dir, desc, expect_frame, HOLD_BYTES);
    end
    if (refused_ids.exists(expect_frame.id)) begin
      return refuse(model, flow, dir, desc, expect_frame, HOLD_REFUSED);
    end

    // Place the frame
    frame.expect_frame = expect_frame;
    frame.dir = dir;
    frame.seq = desc.seq;
    frame.payload = desc.payload;
    frame.frame_bytes = desc.frame_len;
    frame.fin = desc.flags[TCP_FIN];
    expect_frame.held = 1'b1;
    expect_frame.note = "held";
    held_frames++;
    model.count(CNT_HELD_SEGMENTS);

    if (touched.size() == 0) begin
      int at = 0;
      run = new();
      run.dir = dir;
      run.frames.push_back(frame);
      while (at < flow.runs.size() &&
             (flow.runs[at].dir < dir ||
              (flow.runs[at].dir == dir && flow.runs[at].first_start(
          scan_point
      ) < start))) begin
        at++;
      end
      flow.runs.insert(at, run);
    end else begin
      // In sequence order, after every frame that starts at or below it
      int at = 0;
      run = flow.runs[touched[0]];
      while (at < run.frames.size() && int'(seq_diff(run.frames[at].seq, scan_point)) <= start) begin
        at++;
      end
      run.frames.insert(at, frame);
      if (touched.size() == 2) begin
        hd_ref_run upper = flow.runs[touched[1]];
        foreach (upper.frames[f]) run.frames.push_back(upper.frames[f]);
        flow.runs.delete(touched[1]);
      end
    end
    count_changed(flow);
    if (held_chunks > peak_chunks) peak_chunks = held_chunks;
    return 1'b1;
  endfunction

  function bit refuse(hd_ref_model model, hd_ref_flow flow, int dir, hd_ref_desc desc,
                      hd_ref_expect expect_frame, hd_ref_hold_e outcome);
    if (outcome == HOLD_UNCHECKED) begin
      model.add_alert(flow, ALERT_UNCHECKED, dir, desc.seq, 32'(desc.payload_len));
      model.count(CNT_UNCHECKED);
    end else begin
      model.count(CNT_HELD_DROPS);
    end
    if (outcome == HOLD_REFUSED) refusals++;
    expect_frame.note = $sformatf("not held (%s)", outcome.name());
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // In-order segment over held frames
  // ---------------------------------------------------------------------------

  // Compares the in-order segment with every held frame that it overlaps;
  // returns 0 when a byte differs, and the segment is then dropped
  function bit compare(hd_ref_model model, hd_ref_flow flow, int dir, hd_ref_desc desc);
    bit [31:0] scan_point = flow.dirs[dir].next_seq;
    int start = int'(seq_diff(desc.seq, scan_point));
    int finish = start + desc.payload_len;
    if (!holding(flow)) return 1'b1;
    foreach (flow.runs[r]) begin
      if (flow.runs[r].dir != dir) continue;
      foreach (flow.runs[r].frames[f]) begin
        hd_ref_held held = flow.runs[r].frames[f];
        int held_start = int'(seq_diff(held.seq, scan_point));
        int low = (held_start > start) ? held_start : start;
        int high = (held_start + held.length() < finish) ? held_start + held.length() : finish;
        for (int x = low; x < high; x++) begin
          if (desc.payload[x-start] != held.payload[x-held_start]) begin
            model.add_alert(flow, ALERT_CONFLICT, dir, desc.seq, 32'(desc.payload_len));
            model.count(CNT_CONFLICTS);
            return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  // After the scan point moved: every run of the direction that now starts
  // at or below it is read back and delivered in sequence order
  function void advance(hd_ref_model model, hd_ref_flow flow, int dir);
    if (!holding(flow)) return;
    forever begin
      int found = -1;
      foreach (flow.runs[r]) begin
        if (found < 0 && flow.runs[r].dir == dir && flow.runs[r].first_start(
                flow.dirs[dir].next_seq
            ) <= 0) begin
          found = r;
        end
      end
      if (found < 0) break;
      begin
        hd_ref_run run = flow.runs[found];
        flow.runs.delete(found);
        count_changed(flow);
        deliver_run(model, flow, run, -1);
      end
    end
  endfunction

  // Each frame is compared, in sequence order, with every kept frame of the
  // run below it, so a frame dropped between two others does not let the
  // next one through unchecked. Of a differing pair the later-arrived frame
  // is dropped, and a kept frame dropped that way frees the next one to be
  // compared with the frames below it again. Frames then reach the lane in
  // sequence order, dropped ones with their conflict alert.
  function bit frames_differ(hd_ref_held first, hd_ref_held second);
    int offset = int'(seq_diff(second.seq, first.seq));
    for (int x = offset; x < first.length() && x - offset < second.length(); x++) begin
      if (x >= 0 && first.payload[x] != second.payload[x-offset]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void deliver_run(hd_ref_model model, hd_ref_flow flow, hd_ref_run run, int order);
    hd_ref_held frames[$] = run.frames;
    hd_ref_held kept[$];
    bit dropped[int];
    foreach (frames[f]) begin
      hd_ref_held frame = frames[f];
      forever begin
        int against = -1;
        for (int k = kept.size() - 1; k >= 0 && against < 0; k--) begin
          if (frames_differ(kept[k], frame)) against = k;
        end
        if (against < 0) begin
          kept.push_back(frame);
          break;
        end
        if (frame.expect_frame.id > kept[against].expect_frame.id) begin
          dropped[frame.expect_frame.id] = 1'b1;
          break;
        end
        dropped[kept[against].expect_frame.id] = 1'b1;
        kept.delete(against);
      end
    end

    foreach (frames[f]) begin
      hd_ref_held frame = frames[f];
      if (dropped.exists(frame.expect_frame.id)) begin
        model.add_alert(flow, ALERT_CONFLICT, frame.dir, frame.seq, 32'(frame.length()));
        model.count(CNT_CONFLICTS);
        frame.expect_frame.note = "held, conflict at read-back";
        model.settle_frame(frame.expect_frame, VERDICT_DROP, order);
      end else begin
        deliver(model, flow, frame, order);
      end
    end
  endfunction

  function void deliver(hd_ref_model model, hd_ref_flow flow, hd_ref_held frame, int order);
    hd_ref_dir side = flow.dirs[frame.dir];
    int start = int'(seq_diff(frame.seq, side.next_seq));
    int finish = start + frame.length();
    if (start > 0) begin
      // Only a conflict drop inside a run leaves a hole here; the model
      // skips it like a gap so that the run can still be checked
      notes.push_back($sformatf(
                      "flow %08x dir %0d: hole of %0d bytes inside a run after a drop",
                      flow.desc.flow_id,
                      frame.dir,
                      start
                      ));
      side.advance(start);
      side.astate = 0;
      start = 0;
      finish = frame.length();
    end
    if (finish > 0) begin
      model.scan(flow, frame.dir, frame.payload, -start, side.offset_of(side.next_seq),
                 frame.expect_frame.ts);
      if (model.retain != null) model.retain.deliver_held(flow, frame.dir, frame.payload, -start);
      side.advance(finish);
    end
    if (frame.fin && !side.fin_seen && finish >= 0) begin
      side.fin_seen = 1'b1;
      side.fin_seq  = side.next_seq;
      side.next_seq += 1;
    end
    frame.expect_frame.note = "held, delivered";
    model.settle_frame(frame.expect_frame, flow.verdict, order);
  endfunction

  // ---------------------------------------------------------------------------
  // Release and eviction
  // ---------------------------------------------------------------------------

  // Skipped ranges that a release of the flow would announce now: per
  // direction in sequence order, from the scan point to each run and
  // between runs
  function void skip_ranges(hd_ref_flow flow, ref hd_skip_range_t ranges[$]);
    ranges.delete();
    if (!holding(flow)) return;
    for (int dir = 0; dir < 2; dir++) begin
      bit [31:0] point = flow.dirs[dir].next_seq;
      foreach (flow.runs[r]) begin
        hd_ref_run run = flow.runs[r];
        int gap;
        if (run.dir != dir) continue;
        gap = run.first_start(point);
        if (gap > 0) begin
          hd_skip_range_t range = '0;
          range.valid = 1'b1;
          range.dir = 1'(dir);
          range.length = 24'(gap);
          range.start_seq = point;
          ranges.push_back(range);
        end
        point = point + 32'(run.finish(point));
      end
    end
  endfunction

  function hd_event_t evict_event(hd_ref_flow flow, hd_skip_range_t ranges[$], int reason,
                                  int chunks);
    hd_event_t event_record = '0;
    hd_evict_body_t body = '0;
    event_record.hdr.kind = EVENT_EVICTION;
    event_record.hdr.reason = 8'(reason);
    event_record.hdr.count = 32'(chunks);
    event_record.hdr.flow_id = flow.desc.flow_id;
    foreach (ranges[i]) if (i < HOLDER_RUNS) body.ranges[i] = ranges[i];
    event_record.body = EVENT_BODY_W'(body);
    return event_record;
  endfunction

  // Delivers every run after its skipped range, returns the direction's
  // automaton to the root at each skip and raises the one event
  function void release_flow(hd_ref_model model, hd_ref_flow flow, int order, int reason);
    hd_skip_range_t ranges[$];
    hd_ref_run held_runs[$];
    int chunks = flow_chunks(flow);
    if (!holding(flow)) return;
    skip_ranges(flow, ranges);
    held_runs = flow.runs;
    flow.runs.delete();
    count_changed(flow);
    for (int dir = 0; dir < 2; dir++) begin
      foreach (held_runs[r]) begin
        hd_ref_dir side = flow.dirs[dir];
        int gap;
        if (held_runs[r].dir != dir) continue;
        gap = held_runs[r].first_start(side.next_seq);
        if (gap > 0) begin
          side.advance(gap);
          side.astate = 0;
        end
        deliver_run(model, flow, held_runs[r], order);
      end
    end
    model.events.push_back(evict_event(flow, ranges, reason, chunks));
    model.count(CNT_EVICTIONS);
  endfunction

  // A teardown, a refused insert or an insert without a place of a flow
  // that still holds segments
  // A victim released by its own teardown before its eviction task runs may
  // already have been chosen, and that task then takes a directory lookup
  // and finds nothing to give up.
  function void teardown(hd_ref_model model, hd_ref_flow flow, int order);
    if (!holding(flow)) return;
    release_flow(model, flow, order, SEG_REASON_RELEASE);
    releases++;
    if (teardown_races.exists(flow.desc.flow_id)) race_releases++;
  endfunction

  // ---------------------------------------------------------------------------
  // Evictions decided by the block
  // ---------------------------------------------------------------------------

  function void add_pending(hd_event_t event_record);
    pending[event_record.hdr.flow_id].push_back(event_record);
    evict_times[event_record.hdr.flow_id].push_back(longint'(event_record.hdr.time_ns));
  endfunction

  static function string ranges_text(hd_skip_range_t ranges[$]);
    string text = "";
    foreach (ranges[i]) begin
      text = {
        text, $sformatf(" %0d:%08x+%0d", ranges[i].dir, ranges[i].start_seq, ranges[i].length)
      };
    end
    return text;
  endfunction

  static function void event_ranges(hd_event_t event_record, ref hd_skip_range_t ranges[$]);
    hd_evict_body_t body = hd_evict_body_t'(event_record.body);
    ranges.delete();
    for (int i = 0; i < HOLDER_RUNS; i++)
    if (body.ranges[i].valid) ranges.push_back(body.ranges[i]);
  endfunction

  // Called before each frame of a holding flow (frame_ts) and at the end of
  // the run (frame_ts < 0). An eviction is placed before a frame that
  // arrived less than SEG_EVICT_WINDOW_NS before its event, or at the end,
  // and only where the model's own release would announce exactly the
  // event's ranges and free exactly its count of chunks. The ranges alone
  // stay the same while frames join the back of the last run, so the count
  // finds the frame after which the block drained the holder.

  function void place_evictions(hd_ref_model model, hd_ref_flow flow, longint frame_ts, int order);
    bit [31:0] flow_id = flow.desc.flow_id;
    if (frame_ts >= 0) now_ns = frame_ts;
    if (!pending.exists(flow_id) || !holding(flow)) return;
    foreach (pending[flow_id][e]) begin
      hd_skip_range_t want[$];
      hd_skip_range_t have[$];
      longint event_ns = longint'(pending[flow_id][e].hdr.time_ns);
      event_ranges(pending[flow_id][e], want);
      skip_ranges(flow, have);
      if (frame_ts >= 0 && frame_ts < event_ns - SEG_EVICT_WINDOW_NS) begin
        if (int'(pending[flow_id][e].hdr.count) == flow_chunks(flow) &&
            ranges_text(want) == ranges_text(have)) begin
          misses[$sformatf("%08x@%0d", flow_id, event_ns)].push_back($sformatf(
                 " [fits before frame at %0d ns, outside the window]", frame_ts));
        end
        continue;
      end
      if (int'(pending[flow_id][e].hdr.count) != flow_chunks(flow) ||
          ranges_text(want) != ranges_text(have)) begin
        string key = $sformatf("%08x@%0d", flow_id, event_ns);
        misses[key].push_back($sformatf(" [before frame at %0d ns: %0d chunks,%s]", frame_ts,
                                        flow_chunks(flow), ranges_text(have)));
        continue;
      end
      begin
        longint frame_ns = now_ns;
        check_victim(flow, event_ns);
        pending[flow_id].delete(e);
        // The eviction's task takes the flow's cell through the directory
        model.count(CNT_LOOKUPS);

        // The block freed the chunks by the event, which may come before
        // the point where the model places it, so the victim checks of
        // later events must see the holder empty from the event on
        if (frame_ts < 0 || event_ns < now_ns) now_ns = event_ns;
        if (counts.exists(flow_id) && now_ns < counts[flow_id][$].ts) now_ns = counts[flow_id][$].ts;
        release_flow(model, flow, order, SEG_REASON_EVICT);
        now_ns = frame_ns;
        evictions_matched++;
        return;
      end
    end
  endfunction

  // The victim is chosen some time before the drain that raises its event.
  // At some moment in that window it must hold the most chunks of every
  // holder not itself chosen by then, and among holders of as many chunks
  // it must have reached its count last (Hiddenite-DPI Interface
  // specification, section 5.3). The moments tried are the changes of any
  // count and the events of the other victims, because a write of
  // SEGMENT_WATERMARK chooses victims between frames.
  function void check_victim(hd_ref_flow flow, longint event_ns);
    bit [31:0] mine = flow.desc.flow_id;
    longint times[$];
    string why;
    times.push_back(event_ns);
    foreach (counts[id]) begin
      foreach (counts[id][i]) begin
        longint at = counts[id][i].ts;
        if (at >= event_ns - SEG_TAKE_WINDOW_NS && at < event_ns) times.push_back(at);
      end
    end
    foreach (evict_times[id]) begin
      if (id == mine) continue;
      foreach (evict_times[id][e]) begin
        longint at = evict_times[id][e];
        if (at >= event_ns - SEG_TAKE_WINDOW_NS && at < event_ns) times.push_back(at);
      end
    end
    foreach (times[t]) begin
      if (largest_at(mine, times[t], why)) return;
    end
    void'(largest_at(mine, event_ns, why));
    errors.push_back($sformatf("eviction of flow %08x at %0d ns: %s", mine, event_ns, why));
  endfunction

  // Whether a flow is the victim the block must choose at a time
  function bit largest_at(bit [31:0] mine, longint at, output string why);
    hd_ref_count_t me = count_at(mine, at);
    why = "";
    if (me.chunks == 0) begin
      why = "it held nothing";
      return 1'b0;
    end
    foreach (counts[id]) begin
      hd_ref_count_t other;
      bit chosen = 1'b0;
      if (id == mine || count_peaks[id] < me.chunks) continue;
      other = count_at(id, at);
      if (other.chunks == 0) continue;
      // A holder with an eviction record after it reached its count was
      // chosen by then, or already drained where the model has yet to place
      // the drain, so it is no rival
      if (evict_times.exists(id)) begin
        foreach (evict_times[id][e]) begin
          if (evict_times[id][e] >= other.ts && evict_times[id][e] <= at + SEG_TAKE_WINDOW_NS) begin
            chosen = 1'b1;
          end
        end
      end
      if (chosen) continue;
      if (other.chunks > me.chunks || (other.chunks == me.chunks && other.ts > me.ts)) begin
        why = $sformatf("%0d chunks since %0d ns while flow %08x held %0d since %0d ns", me.chunks,
                        me.ts, id, other.chunks, other.ts);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Evictions still pending at the end are placed there or reported
  function void finish(hd_ref_model model);
    foreach (model.flow_order[i]) begin
      hd_ref_flow flow = model.flows[model.flow_order[i]];
      place_evictions(model, flow, -1, -1);
    end
    foreach (pending[flow_id]) begin
      foreach (pending[flow_id][e]) begin
        hd_skip_range_t ranges[$];
        string key = $sformatf("%08x@%0d", flow_id, longint'(pending[flow_id][e].hdr.time_ns));
        event_ranges(pending[flow_id][e], ranges);
        errors.push_back($sformatf(
                         "eviction of flow %08x at %0d ns (%0d chunks, ranges%s) fits no state of the flow",
                         flow_id,
                         longint'(pending[flow_id][e].hdr.time_ns),
                         int'(pending[flow_id][e].hdr.count),
                         ranges_text(
                             ranges
                         )
                         ));
        if (misses.exists(key)) begin
          string text = "";
          foreach (misses[key][m]) begin
            if (m < 2 || m >= misses[key].size() - 3) text = {text, misses[key][m]};
          end
          notes.push_back($sformatf("flow %08x: %0d states tried in the window, first and last:%s",
                                    flow_id, misses[key].size(), text));
        end
      end
    end
  endfunction

  function int frames_still_held(hd_ref_model model);
    int total = 0;
    foreach (model.flows[k])
    foreach (model.flows[k].runs[r]) total += model.flows[k].runs[r].frames.size();
    return total;
  endfunction
endclass
