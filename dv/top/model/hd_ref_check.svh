// =============================================================================
// hd_ref_check.svh: scoreboards for egress, rings, counters and records
// =============================================================================

// Key-line bytes compared with the model: all but the timer bytes 0 and 1,
// which belong to the wheel
function automatic bit [511:0] key_line_mask();
  bit [511:0] mask = '0;
  for (int k = 2; k < 64; k++) mask[8*k+:8] = 8'hFF;
  return mask;
endfunction

// The reread flag depends on residency, and the holder index and the
// retained copy's fields on allocation and the wheel, so none of them is
// compared
function automatic bit [511:0] state_line_mask();
  bit [511:0] mask = ~(512'd1 << LINE_REREAD);
  int bases[2] = '{LINE_DIR0, LINE_DIR1};
  foreach (bases[d]) mask[bases[d]+DIR_RETAINER+:DIR_BLOCK_W-DIR_RETAINER] = '0;
  mask[LINE_HOLDER+:LINE_HOLDER_W] = '0;
  return mask;
endfunction

localparam bit [511:0] STATE_LINE_MASK = state_line_mask();

class hd_ref_scoreboard;
  string       name;
  int          errors;
  int          max_reports;
  hd_ref_block got_blocks      [$];
  hd_event_t   got_events      [$];
  int          compared_frames;
  int          compared_hits;

  function new(string test_name);
    name = test_name;
    max_reports = 60;
  endfunction

  function void error(string text);
    errors++;
    if (errors <= max_reports) $display("ERROR %s: %s", name, text);
  endfunction

  function void note(string text);
    $display("%s: %s", name, text);
  endfunction

  // ---------------------------------------------------------------------------
  // Egress
  // ---------------------------------------------------------------------------

  static function string flow_name(hd_ref_model model, string flow);
    hd_ref_flow record;
    if (!model.flows.exists(flow)) return flow;
    record = model.flows[flow];
    return $sformatf(
        "flow %08x %s %s",
        record.desc.flow_id,
        record.desc.is_tcp ? "TCP" : "UDP",
        record.state.name()
    );
  endfunction

  // Every sent frame must leave once, unchanged, with its mirror flag and
  // timestamp, in completion order within its flow (arrival order, except
  // that a held frame completes when it is delivered); no other frame may
  // leave. Frames marked any_outcome may leave or not, in their place.
  function void check_egress(hd_ref_model model, hd_frame tx_frames[$], int first_id = 0);
    hd_ref_expect by_id[int];
    hd_ref_expect last_sent[string];
    int seen[int];
    foreach (model.expects[i]) by_id[model.expects[i].id] = model.expects[i];
    foreach (tx_frames[i]) begin
      hd_frame out = tx_frames[i];
      hd_ref_expect want;
      if (out.id < first_id) continue;
      if (!by_id.exists(out.id)) begin
        error($sformatf("egress frame %0d (ts %0d) matches no ingress frame", i, out.ts));
        continue;
      end
      want = by_id[out.id];
      if (seen.exists(out.id)) begin
        error($sformatf("frame %0d left twice", out.id));
        continue;
      end
      seen[out.id] = 1;
      compared_frames++;
      if (!want.send && !want.any_outcome) begin
        error($sformatf(
              "frame %0d (%s%s) left, expected dropped",
              out.id,
              flow_name(
                  model, want.flow
              ),
              want.note == "" ? "" : {", ", want.note}
              ));
        continue;
      end
      if (out.data != want.data) begin
        error($sformatf(
              "frame %0d changed at byte %0d", out.id, first_difference(want.data, out.data)));
      end
      if (!want.any_outcome && out.mirror != want.mirror) begin
        error($sformatf(
              "frame %0d (%s, ts %0d%s) mirror %0b, expected %0b",
              out.id,
              flow_name(
                  model, want.flow
              ),
              want.ts,
              want.note == "" ? "" : {", ", want.note},
              out.mirror,
              want.mirror
              ));
      end
      begin
        string group = (want.group != "") ? want.group : want.flow;
        if (last_sent.exists(group) && last_sent[group].order > want.order) begin
          error($sformatf("frame %0d%s left after frame %0d of its flow", out.id,
                          want.note == "" ? "" : {" (", want.note, ")"}, last_sent[group].id));
        end
        last_sent[group] = want;
      end
    end
    foreach (model.expects[i]) begin
      hd_ref_expect want = model.expects[i];
      if (want.id < first_id) continue;
      if (want.send && !want.any_outcome && !seen.exists(want.id)) begin
        error($sformatf(
              "frame %0d (%s, %0d bytes, ts %0d%s) never left",
              want.id,
              flow_name(
                  model, want.flow
              ),
              want.data.size(),
              want.ts,
              want.note == "" ? "" : {", ", want.note}
              ));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Hit ring
  // ---------------------------------------------------------------------------

  function void add_hit_block(bytes_t data);
    hd_ref_block block = new();
    bit [255:0] header = '0;
    hd_hit_hdr_t fields;
    int entries;
    for (int i = 0; i < 32; i++) header[8*i+:8] = data[i];
    fields  = header;
    entries = int'(fields.entries);
    if (fields.marker != HIT_MARKER) begin
      error($sformatf("hit block marker %04x", fields.marker));
      return;
    end
    if (int'(fields.engine) >= ENGINES) error($sformatf("hit block engine %0d", fields.engine));
    block.flow_id = fields.flow_id;
    block.dir = int'(fields.dir);
    block.continuation = fields.flags[0];
    block.ts = longint'(fields.timestamp);
    block.base = fields.base_offset;
    for (int e = 0; e < entries; e++) begin
      bit [31:0] entry = {data[32+4*e+3], data[32+4*e+2], data[32+4*e+1], data[32+4*e]};
      block.pattern.push_back(int'(entry[31:23]));
      block.offset.push_back(int'(entry[22:0]));
    end
    for (int e = entries; e < ((entries + 3) / 4) * 4; e++) begin
      if ({data[32+4*e+3], data[32+4*e+2], data[32+4*e+1], data[32+4*e]} != 0) begin
        error($sformatf("hit block %s: padding entry %0d not zero", block.id_text(), e));
      end
    end
    got_blocks.push_back(block);
  endfunction

  static function string hit_text(hd_ref_block block, int index);
    return $sformatf(
        "%08x/%0d/%0d/%0d",
        block.flow_id,
        block.dir,
        block.base + 64'(block.offset[index]),
        block.pattern[index]
    );
  endfunction

  // Blocks are matched by flow, direction, timestamp, base offset and
  // continuation; the hits inside a block are compared as a multiset
  function void check_hits(hd_ref_model model);
    int want[string];
    int got [string];
    foreach (model.blocks[b]) begin
      hd_ref_block block = model.blocks[b];
      for (int i = 0; i < block.pattern.size(); i++) begin
        want[{block.id_text(), " ", hit_text(block, i)}]++;
      end
      want[{block.id_text(), " block"}]++;
    end
    foreach (got_blocks[b]) begin
      hd_ref_block block = got_blocks[b];
      for (int i = 0; i < block.pattern.size(); i++) begin
        got[{block.id_text(), " ", hit_text(block, i)}]++;
      end
      got[{block.id_text(), " block"}]++;
    end
    foreach (want[k]) begin
      int have = got.exists(k) ? got[k] : 0;
      if (have != want[k]) error($sformatf("hit %s: %0d reported, expected %0d", k, have, want[k]));
      compared_hits += want[k];
    end
    foreach (got[k]) begin
      if (!want.exists(k)) error($sformatf("hit %s: %0d reported, none expected", k, got[k]));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Event ring
  // ---------------------------------------------------------------------------

  // The header is bytes 0 to 23 and the body starts at byte 24, each a
  // little-endian field list
  function void add_event(bytes_t data);
    hd_event_t value;
    bit [$bits(hd_event_hdr_t)-1:0] header = '0;
    bit [EVENT_BODY_W-1:0] body = '0;
    for (int i = 0; i < $bits(hd_event_hdr_t) / 8; i++) header[8*i+:8] = data[i];
    for (int i = 0; i < EVENT_BODY_W / 8; i++) body[8*i+:8] = data[$bits(hd_event_hdr_t)/8+i];
    value.hdr  = header;
    value.body = body;
    got_events.push_back(value);
  endfunction

  // Time and slot are not compared; every other header field and the body
  // are, as a multiset. The specification gives no order of an eviction's
  // ranges, so they are sorted.
  static function string event_text(hd_event_t value);
    value.hdr.time_ns = '0;
    value.hdr.slot = '0;
    // A flow-end record rebuilds its last time from the stored bits
    // [49:10] and its own time, so only those bits are compared
    if (value.hdr.kind == EVENT_FLOW_END) begin
      hd_end_body_t body = hd_end_body_t'(value.body);
      body.last_time[LINE_TIME_SHIFT-1:0] = '0;
      value.body = EVENT_BODY_W'(body);
    end
    if (value.hdr.kind == EVENT_EVICTION) begin
      hd_evict_body_t body = hd_evict_body_t'(value.body);
      hd_skip_range_t ranges[$];
      for (int i = 0; i < HOLDER_RUNS; i++) if (body.ranges[i].valid) ranges.push_back(body.ranges[i]);
      ranges.sort() with ({item.dir, item.start_seq, item.length});
      body.ranges = '0;
      foreach (ranges[i]) body.ranges[i] = ranges[i];
      value.body = EVENT_BODY_W'(body);
    end
    return $sformatf(
        "kind %0d reason %0d flags %0h count %0d flow %08x body %0h",
        value.hdr.kind,
        value.hdr.reason,
        value.hdr.flags,
        value.hdr.count,
        value.hdr.flow_id,
        value.body
    );
  endfunction

  // Field differences against the written events of the same kind and flow
  function void explain_event(hd_ref_model model, string key);
    foreach (model.events[i]) begin
      if (event_text(model.events[i]) != key) continue;
      foreach (got_events[g]) begin
        if (got_events[g].hdr.kind != model.events[i].hdr.kind ||
            got_events[g].hdr.flow_id != model.events[i].hdr.flow_id) continue;
        if (model.events[i].hdr.kind == EVENT_FLOW_END) begin
          hd_end_body_t want_body = hd_end_body_t'(model.events[i].body);
          hd_end_body_t got_body = hd_end_body_t'(got_events[g].body);
          note($sformatf(
               "  written: reason %0d first %0d/%0d last %0d/%0d dir0 %0d pkts %0d B flags %02h (%0d %0d %02h) dir1 %0d pkts %0d B flags %02h (%0d %0d %02h) key %0s",
               got_events[g].hdr.reason, got_body.first_time, want_body.first_time,
               got_body.last_time, want_body.last_time, got_body.dir0.packets,
               got_body.dir0.bytes, got_body.dir0.tcp_flags, want_body.dir0.packets,
               want_body.dir0.bytes, want_body.dir0.tcp_flags, got_body.dir1.packets,
               got_body.dir1.bytes, got_body.dir1.tcp_flags, want_body.dir1.packets,
               want_body.dir1.bytes, want_body.dir1.tcp_flags,
               (got_body.key == want_body.key) ? "same" : "differs"));
        end else begin
          note($sformatf("  written: %s", event_text(got_events[g])));
        end
      end
      return;
    end
  endfunction

  // Exact matches first; a written record that is an accepted variant of a
  // still unmatched expected record (a late frame counted) then matches it
  function void check_events(hd_ref_model model, bit ignore_errors = 1'b0);
    int want[string];
    int extra[string];
    string unmatched[$];
    foreach (model.seg.errors[i]) error(model.seg.errors[i]);
    foreach (model.refusal_errors[i]) error(model.refusal_errors[i]);
    foreach (model.seg.notes[i]) note({"model: ", model.seg.notes[i]});
    foreach (model.events[i]) want[event_text(model.events[i])]++;
    foreach (got_events[i]) begin
      string key;
      if (ignore_errors && got_events[i].hdr.kind == EVENT_ERROR) continue;
      key = event_text(got_events[i]);
      if (want.exists(key) && want[key] > 0) want[key]--;
      else unmatched.push_back(key);
    end
    foreach (unmatched[u]) begin
      bit matched = 1'b0;
      foreach (model.alternates[index]) begin
        string base = event_text(model.events[index]);
        if (matched || !want.exists(base) || want[base] == 0) continue;
        foreach (model.alternates[index][a]) begin
          if (!matched && event_text(model.alternates[index][a]) == unmatched[u]) begin
            want[base]--;
            matched = 1'b1;
          end
        end
      end
      if (!matched) extra[unmatched[u]]++;
    end
    foreach (want[k]) begin
      if (want[k] > 0) begin
        error($sformatf("event %s: %0d missing", k, want[k]));
        explain_event(model, k);
      end
    end
    foreach (extra[k]) error($sformatf("event %s: %0d written, none expected", k, extra[k]));
  endfunction

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  // Counters whose value depends only on the frames; the cell, table and
  // memory counters depend on timing and are checked by relations
  function void check_counters(hd_ref_model model, longint unsigned got[REF_COUNTERS],
                               bit with_hits = 1'b1);
    hd_counter_e exact[$] = '{
        CNT_RX_FRAMES,
        CNT_RX_BYTES,
        CNT_BYPASS_FRAMES,
        CNT_LOOKUPS,
        CNT_RETRANSMIT,
        CNT_OUT_OF_WINDOW,
        CNT_FLOW_ENDS,
        CNT_ALERTS,
        CNT_EVICTIONS,
        CNT_UNCHECKED,
        CNT_CONFLICTS
    };
    int exact_new[$] = '{
        INDEX_PARKED_DROPS, INDEX_EARLY_DATA_DROPS, INDEX_WHEEL_NO_BLOCK, INDEX_SYN_DATA,
        INDEX_SYNACK_DROPS
    };
    // Frames whose outcome is left open may add to these
    hd_counter_e ranged[$] = '{
        CNT_TX_FRAMES, CNT_DROP_FRAMES, CNT_MIRROR_FRAMES, CNT_UNTRACKED, CNT_TX_BYTES
    };
    longint unsigned inserts_min = model.live_records();
    longint unsigned inserts_max = model.established_flows();
    if (with_hits) exact.push_back(CNT_HITS);
    // A frame still held at the end may instead have been refused by the
    // block where the test leaves refusals open
    if (!model.seg.refusals_open) begin
      exact.push_back(CNT_HELD_DROPS);
      exact.push_back(CNT_HELD_SEGMENTS);
    end else if (got[CNT_HELD_SEGMENTS] > model.counters[CNT_HELD_SEGMENTS] ||
                 got[CNT_HELD_SEGMENTS] + longint'(model.seg.frames_still_held(model)) <
                 model.counters[CNT_HELD_SEGMENTS]) begin
      error($sformatf("counter CNT_HELD_SEGMENTS = %0d, expected %0d (-%0d still held)",
                      got[CNT_HELD_SEGMENTS], model.counters[CNT_HELD_SEGMENTS],
                      model.seg.frames_still_held(model)));
    end
    if (model.seg.refusals_open && (got[CNT_HELD_DROPS] < model.counters[CNT_HELD_DROPS] ||
        got[CNT_HELD_DROPS] > model.counters[CNT_HELD_DROPS] +
        longint'(model.seg.frames_still_held(model)))) begin
      error($sformatf("counter CNT_HELD_DROPS = %0d, expected %0d (+%0d still held)",
                      got[CNT_HELD_DROPS], model.counters[CNT_HELD_DROPS],
                      model.seg.frames_still_held(model)));
    end
    // Expiry and renumber tasks of the wheel are directory lookups too, and
    // their number depends on timing, so frames only bound LOOKUPS from below
    if (model.age != null) begin
      exact = exact.find(x) with (x != CNT_LOOKUPS);
      if (got[CNT_LOOKUPS] < model.counters[CNT_LOOKUPS]) begin
        error($sformatf("counter CNT_LOOKUPS = %0d, at least %0d expected", got[CNT_LOOKUPS],
                        model.counters[CNT_LOOKUPS]));
      end
    end
    // Each parked TCP context's retry is a lookup. A refusal that left no
    // trace is not placed, and a flow of full_at_retry may have been refused
    // before the retry that found no place, so each may add one. So may the
    // eviction task of a victim that its teardown released first.
    if ((model.traceless_open || model.retry_fulls != 0 || model.seg.race_releases != 0) &&
        model.age == null) begin
      longint unsigned lookups_max = model.counters[CNT_LOOKUPS] + model.open_lookups();
      exact = exact.find(x) with (x != CNT_LOOKUPS);
      if (got[CNT_LOOKUPS] < model.counters[CNT_LOOKUPS] || got[CNT_LOOKUPS] > lookups_max) begin
        error($sformatf("counter CNT_LOOKUPS = %0d, expected %0d to %0d", got[CNT_LOOKUPS],
                        model.counters[CNT_LOOKUPS], lookups_max));
      end
    end
    foreach (exact[i]) begin
      if (got[exact[i]] != model.counters[exact[i]]) begin
        error($sformatf(
              "counter %s = %0d, expected %0d",
              exact[i].name(),
              got[exact[i]],
              model.counters[exact[i]]
              ));
      end
    end
    if (!model.park_refusals_open) exact_new.push_back(INDEX_PARK_REFUSED);
    foreach (exact_new[i]) begin
      if (got[exact_new[i]] != model.counters[exact_new[i]]) begin
        error($sformatf("counter %s = %0d, expected %0d", ref_counter_name(exact_new[i]),
                        got[exact_new[i]], model.counters[exact_new[i]]));
      end
    end

    // A parked TCP context that dropped nothing and held nothing is
    // inserted by its retry as if never refused, so where a test leaves such
    // refusals open every TCP flow inserted without a refusal may have had one
    begin
      longint unsigned refused_max = model.counters[CNT_REFUSED_INSERTS] + model.open_refusals();
      if (got[CNT_REFUSED_INSERTS] < model.counters[CNT_REFUSED_INSERTS] ||
          got[CNT_REFUSED_INSERTS] > refused_max) begin
        error($sformatf("counter CNT_REFUSED_INSERTS = %0d, expected %0d to %0d",
                        got[CNT_REFUSED_INSERTS], model.counters[CNT_REFUSED_INSERTS],
                        refused_max));
      end
    end

    foreach (ranged[i]) begin
      longint unsigned slack = (ranged[i] == CNT_TX_BYTES) ? model.open_bytes : model.open_frames;
      if (got[ranged[i]] < model.counters[ranged[i]] ||
          got[ranged[i]] > model.counters[ranged[i]] + slack) begin
        error($sformatf("counter %s = %0d, expected %0d (+%0d open)", ranged[i].name(),
                        got[ranged[i]], model.counters[ranged[i]], slack));
      end
    end
    if (got[CNT_TX_FRAMES] + got[CNT_DROP_FRAMES] != model.counters[CNT_TX_FRAMES] +
        model.counters[CNT_DROP_FRAMES] + model.open_frames) begin
      error($sformatf("TX_FRAMES %0d + DROP_FRAMES %0d, expected %0d", got[CNT_TX_FRAMES],
                      got[CNT_DROP_FRAMES], model.counters[CNT_TX_FRAMES] +
                      model.counters[CNT_DROP_FRAMES] + model.open_frames));
    end
    for (int n = 1; n < ERR_CLASSES; n++) begin
      if (got[int'(CNT_ERR_BASE)+n] != model.counters[int'(CNT_ERR_BASE)+n]) begin
        error($sformatf(
              "counter ERR_%0d = %0d, expected %0d",
              n,
              got[int'(CNT_ERR_BASE)+n],
              model.counters[int'(CNT_ERR_BASE)+n]
              ));
      end
    end
    check_lookups(got);
    if (got[CNT_INSERTS] < inserts_min || got[CNT_INSERTS] > inserts_max) begin
      error($sformatf("INSERTS %0d outside %0d..%0d", got[CNT_INSERTS], inserts_min, inserts_max));
    end
    if (got[CNT_INSERTS] - got[CNT_DELETES] != inserts_min) begin
      error($sformatf(
            "INSERTS %0d - DELETES %0d != live records %0d",
            got[CNT_INSERTS],
            got[CNT_DELETES],
            inserts_min
            ));
    end
    if (got[CNT_TABLE_FULL] != model.counters[CNT_TABLE_FULL]) begin
      error($sformatf("TABLE_FULL = %0d, expected %0d", got[CNT_TABLE_FULL],
                      model.counters[CNT_TABLE_FULL]));
    end
    // Drops at the reference cap or above the page share can only be frames
    // whose outcome the model leaves open, besides the share drops that the
    // model was given
    if (got[CNT_PAGE_LIMIT_DROPS] < model.counters[CNT_PAGE_LIMIT_DROPS]) begin
      error($sformatf("PAGE_LIMIT_DROPS %0d, %0d given to the model", got[CNT_PAGE_LIMIT_DROPS],
                      model.counters[CNT_PAGE_LIMIT_DROPS]));
    end
    if (got[CNT_REF_CAP_DROPS] + got[CNT_PAGE_LIMIT_DROPS] >
        model.open_frames + model.counters[CNT_PAGE_LIMIT_DROPS]) begin
      error($sformatf("REF_CAP_DROPS %0d + PAGE_LIMIT_DROPS %0d, at most %0d open frames and %0d share drops",
                      got[CNT_REF_CAP_DROPS], got[CNT_PAGE_LIMIT_DROPS], model.open_frames,
                      model.counters[CNT_PAGE_LIMIT_DROPS]));
    end
  endfunction

  // A lookup joins a resident cell, opens one, or finds its cell at the
  // reference cap or the page share and drops the frame
  function void check_lookups(longint unsigned got[REF_COUNTERS]);
    if (got[CNT_CELL_HITS] + got[CNT_CELL_MISSES] + got[CNT_REF_CAP_DROPS] +
        got[CNT_PAGE_LIMIT_DROPS] != got[CNT_LOOKUPS]) begin
      error($sformatf(
            "CELL_HITS %0d + CELL_MISSES %0d + REF_CAP_DROPS %0d + PAGE_LIMIT_DROPS %0d != LOOKUPS %0d",
            got[CNT_CELL_HITS],
            got[CNT_CELL_MISSES],
            got[CNT_REF_CAP_DROPS],
            got[CNT_PAGE_LIMIT_DROPS],
            got[CNT_LOOKUPS]
            ));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------

  function void check_record(hd_ref_flow flow, bit [511:0] key_line, bit [511:0] state_line,
                             int slot);
    bit [511:0] want_key = flow.key_line();
    bit [511:0] want_state = flow.state_line();
    if ((key_line & key_line_mask()) != (want_key & key_line_mask())) begin
      error($sformatf(
            "flow %08x slot %0d key line %0h, expected %0h",
            flow.desc.flow_id,
            slot,
            key_line & key_line_mask(),
            want_key & key_line_mask()
            ));
    end
    if ((state_line & STATE_LINE_MASK) != (want_state & STATE_LINE_MASK)) begin
      error($sformatf(
            "flow %08x slot %0d state line differs:%s",
            flow.desc.flow_id,
            slot,
            state_diff(
                state_line, want_state
            )
            ));
    end
  endfunction

  // Field list "name got/expected"
  static function string state_diff(bit [511:0] got, bit [511:0] want);
    hd_ref_field_t fields[$];
    string text = "";
    ref_state_fields(fields);
    foreach (fields[f]) begin
      if (ref_field(got, fields[f]) != ref_field(want, fields[f])) begin
        text = {text, $sformatf(
                " %s %0h/%0h", fields[f].name, ref_field(got, fields[f]), ref_field(want, fields[f])
                )};
      end
    end
    return text;
  endfunction
endclass
