// =============================================================================
// hd_ref_refuse.svh: refused inserts taken from the block's output
// =============================================================================

// Records found in HBM after a run, by flow key
class hd_ref_table_view;
  int         copies[string];
  bit [511:0] key_line[string];
  bit [511:0] state_line[string];
endclass

// -----------------------------------------------------------------------------
// Refusal search
// -----------------------------------------------------------------------------

// Which insert the block refuses depends on timing, so the model takes each
// refusal from what the block shows. A flow whose record holds a creation
// time later than its first frame was started again at the frame of that
// time. For every other flow that differs from the model, each point at which
// the flow could have been refused is tried, and the one that leaves its
// first difference latest is taken, if it leaves it later than no refusal
// does. The model is then run once more with every refusal taken, and the
// usual checks, REFUSED_INSERTS included, judge the result.
class hd_ref_refusals;
  localparam int MAX_ROUNDS = 3;

  // Block output
  hd_frame                 rx                           [$];
  bit                      sent[int];
  bit                      sent_mirror[int];
  hd_ref_block             got_blocks                   [$];
  hd_event_t               got_events                   [$];
  hd_ref_table_view        table_view;
  longint unsigned         end_ns;

  // Frames, blocks and events of each flow
  string                   key_of[int];
  int                      frames_of[string]                         [$];
  int                      index_of_ts[string][longint];
  bit               [31:0] flow_id_of[string];
  string                   got_block_of[bit                  [31:0]] [$];
  longint                  ts_of_block[string];
  string                   got_event_of[bit                  [31:0]] [$];
  bit                      full_flow[bit                     [31:0]];

  // Decisions
  bit                      plan[int];
  int                      searched;
  int                      taken;
  int                      runs;
  string                   notes                        [$];

  function new(hd_frame frames[$], hd_frame tx_frames[$], hd_ref_block blocks[$],
               hd_event_t events[$], hd_ref_table_view view, hd_ref_cfg cfg);
    rx = frames;
    got_blocks = blocks;
    got_events = events;
    table_view = view;
    foreach (tx_frames[i]) begin
      sent[tx_frames[i].id] = 1'b1;
      sent_mirror[tx_frames[i].id] = tx_frames[i].mirror;
    end
    foreach (rx[i]) begin
      hd_ref_desc desc = ref_parse(rx[i].data, cfg);
      if (desc.err != ERR_NONE) continue;
      key_of[rx[i].id] = desc.key_text;
      flow_id_of[desc.key_text] = desc.flow_id;
      index_of_ts[desc.key_text][longint'(rx[i].ts)] = frames_of[desc.key_text].size();
      frames_of[desc.key_text].push_back(rx[i].id);
    end
    foreach (got_blocks[b])
      got_block_of[got_blocks[b].flow_id].push_back(block_text(got_blocks[b]));
    foreach (got_events[e]) begin
      got_event_of[got_events[e].hdr.flow_id].push_back(search_text(got_events[e]));
      if (got_events[e].hdr.kind == EVENT_TABLE_FULL) full_flow[got_events[e].hdr.flow_id] = 1'b1;
    end
  endfunction

  // The search places a table-full record by its flow alone, so a wrong
  // count field is left to the final comparison to report
  static function string search_text(hd_event_t value);
    if (value.hdr.kind == EVENT_TABLE_FULL) value.hdr.count = '0;
    return hd_ref_scoreboard::event_text(value);
  endfunction

  function string block_text(hd_ref_block block);
    string text = block.id_text();
    foreach (block.pattern[i]) text = {text, " ", hd_ref_scoreboard::hit_text(block, i)};
    ts_of_block[text] = block.ts;
    return text;
  endfunction

  // A point of a flow that wrote a table-full record is taken as no place
  function hd_ref_model run_once(hd_ref_model proto, bit decisions[int]);
    hd_ref_model model = proto.spawn();
    foreach (decisions[id]) begin
      if (key_of.exists(
              id
          ) && flow_id_of.exists(
              key_of[id]
          ) && full_flow.exists(
              flow_id_of[key_of[id]]
          )) begin
        model.full_after[id] = 1'b1;
      end else begin
        model.refused_after[id] = 1'b1;
      end
    end
    model.parked_by_output(sent);
    foreach (rx[i]) void'(model.process(rx[i]));
    model.seg.finish(model);
    if (model.age != null) model.age.finish(model, end_ns);
    runs++;
    return model;
  endfunction

  // ---------------------------------------------------------------------------
  // Differences of one flow
  // ---------------------------------------------------------------------------

  // Index of the flow's first frame whose egress or hits differ, the number
  // of its frames when only its events or record differ, or one more when
  // nothing does
  function int first_difference(hd_ref_model model, string key, hd_ref_expect by_id[int],
                                string want_blocks[bit [31:0]][$]);
    int frames = frames_of[key].size();
    int first = frames + 1;
    hd_ref_flow flow = model.flows[key];
    bit [31:0] flow_id = flow.desc.flow_id;

    // Egress
    foreach (frames_of[key][i]) begin
      hd_ref_expect want = by_id[frames_of[key][i]];
      bit leaves = want.send && !want.held;
      int id = frames_of[key][i];
      if (want.any_outcome) continue;
      if (leaves != sent.exists(id) || (leaves && sent_mirror[id] != want.mirror)) begin
        first = i;
        break;
      end
    end

    // Hit blocks, placed at the frame of their time stamp
    begin
      int count[string];
      if (want_blocks.exists(flow_id))
        foreach (want_blocks[flow_id][b]) count[want_blocks[flow_id][b]]++;
      if (got_block_of.exists(flow_id))
        foreach (got_block_of[flow_id][b]) count[got_block_of[flow_id][b]]--;
      foreach (count[text]) begin
        longint ts = ts_of_block[text];
        int at = 0;
        if (count[text] == 0) continue;
        if (index_of_ts[key].exists(ts)) at = index_of_ts[key][ts];
        if (at < first) first = at;
      end
    end

    // Events and the record
    if (first > frames && !same_events(model, flow_id)) first = frames;
    if (first > frames && !same_record(model, key, flow)) first = frames;
    return first;
  endfunction

  function bit same_events(hd_ref_model model, bit [31:0] flow_id);
    int count[string];
    foreach (model.events[i]) begin
      if (model.events[i].hdr.flow_id == flow_id) count[search_text(model.events[i])]++;
    end
    if (got_event_of.exists(flow_id)) begin
      foreach (got_event_of[flow_id][e]) begin
        string text = got_event_of[flow_id][e];
        if (count.exists(text) && count[text] > 0) begin
          count[text]--;
          continue;
        end
        // A late frame counted in a flow-end record
        foreach (model.alternates[index]) begin
          foreach (model.alternates[index][a]) begin
            string base = hd_ref_scoreboard::event_text(model.events[index]);
            if (hd_ref_scoreboard::event_text(
                    model.alternates[index][a]
                ) == text && count.exists(
                    base
                ) && count[base] > 0) begin
              count[base]--;
              text = "";
            end
          end
        end
        if (text != "") return 1'b0;
      end
    end
    foreach (count[text]) if (count[text] != 0) return 1'b0;
    return 1'b1;
  endfunction

  function bit same_record(hd_ref_model model, string key, hd_ref_flow flow);
    int copies = table_view.copies.exists(key) ? table_view.copies[key] : 0;
    if (flow.unchecked) return 1'b1;
    if (copies != (flow.record ? 1 : 0)) return 1'b0;
    if (!flow.record) return 1'b1;
    return ((table_view.key_line[key] & key_line_mask()) == (flow.key_line() & key_line_mask())) &&
        ((table_view.state_line[key] & STATE_LINE_MASK) == (flow.state_line() & STATE_LINE_MASK));
  endfunction

  function void differences(hd_ref_model model, ref int first[string]);
    hd_ref_expect by_id[int];
    string want_blocks[bit [31:0]][$];
    foreach (model.expects[i]) by_id[model.expects[i].id] = model.expects[i];
    foreach (model.blocks[b])
    want_blocks[model.blocks[b].flow_id].push_back(block_text(model.blocks[b]));
    first.delete();
    foreach (frames_of[key]) begin
      if (!model.flows.exists(key)) continue;
      first[key] = first_difference(model, key, by_id, want_blocks);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Search
  // ---------------------------------------------------------------------------

  // Flows started again at the creation time of their record
  function void restarts(hd_ref_model model);
    foreach (frames_of[key]) begin
      hd_ref_flow flow;
      longint created;
      if (!model.flows.exists(key) || !table_view.copies.exists(key)) continue;
      flow = model.flows[key];
      if (table_view.copies[key] != 1 || !flow.record) continue;
      created = longint'(table_view.key_line[key][8*KEY_CREATED+:64]);
      if (created == flow.created || !index_of_ts[key].exists(created)) continue;
      if (index_of_ts[key][created] == 0) continue;
      plan[frames_of[key][index_of_ts[key][created]-1]] = 1'b1;
    end
  endfunction

  function void search(hd_ref_model proto);
    hd_ref_model model;
    int first[string];
    model = run_once(proto, plan);
    restarts(model);
    model = run_once(proto, plan);
    differences(model, first);

    // A UDP flow can be refused again after it starts anew, so flows that
    // still differ are searched again with the points already taken
    for (int round = 0; round < MAX_ROUNDS; round++) begin
      int best_first[string];
      int best_point[string];
      int points[string][$];
      int trials = 0;
      foreach (first[key]) begin
        if (first[key] > frames_of[key].size() || !model.eligible.exists(key)) continue;
        foreach (model.eligible[key][p]) begin
          if (!plan.exists(model.eligible[key][p])) points[key].push_back(model.eligible[key][p]);
        end
        if (points[key].size() == 0) continue;
        best_first[key] = first[key];
        best_point[key] = -1;
        if (points[key].size() > trials) trials = points[key].size();
      end
      if (round == 0) searched = points.size();
      if (trials == 0) break;

      // Latest point first, one trial of every flow per run
      for (int trial = 0; trial < trials; trial++) begin
        bit decisions  [int] = plan;
        int trial_first[string];
        foreach (points[key]) begin
          if (trial < points[key].size()) decisions[points[key][points[key].size()-1-trial]] = 1'b1;
        end
        model = run_once(proto, decisions);
        differences(model, trial_first);
        foreach (points[key]) begin
          if (trial >= points[key].size() || !trial_first.exists(key)) continue;
          if (trial_first[key] > best_first[key]) begin
            best_first[key] = trial_first[key];
            best_point[key] = points[key][points[key].size()-1-trial];
          end
        end
      end

      begin
        int added = 0;
        foreach (best_point[key]) begin
          if (best_point[key] < 0) continue;
          plan[best_point[key]] = 1'b1;
          taken++;
          added++;
        end
        if (added == 0) break;
      end
      model = run_once(proto, plan);
      differences(model, first);
    end
  endfunction

  // Held frames that the model delivered and the block never sent were
  // refused by the store at hold time, where the test leaves that open. So
  // were the frames that the model still holds at the end of a flow whose
  // record names no holder.
  function int refused_holds(hd_ref_model proto, hd_ref_model model);
    int added = 0;
    if (!proto.seg.refusals_open) return 0;
    foreach (model.flows[key]) begin
      hd_ref_flow flow = model.flows[key];
      if (!flow.record || flow.runs.size() == 0) continue;
      if (!table_view.copies.exists(key) || table_view.copies[key] != 1) continue;
      if (table_view.state_line[key][LINE_HOLDER_VAL]) continue;
      foreach (flow.runs[r]) begin
        foreach (flow.runs[r].frames[f]) begin
          int id = flow.runs[r].frames[f].expect_frame.id;
          if (proto.seg.refused_ids.exists(id)) continue;
          proto.seg.refused_ids[id] = 1'b1;
          added++;
        end
      end
    end
    foreach (model.expects[i]) begin
      hd_ref_expect want = model.expects[i];
      if (want.send && !sent.exists(
              want.id
          ) && want.note.substr(
              0, 3
          ) == "held" && !proto.seg.refused_ids.exists(
              want.id
          )) begin
        proto.seg.refused_ids[want.id] = 1'b1;
        added++;
      end
    end
    return added;
  endfunction

  // The model of the final decisions; no search when the block refused
  // nothing, so every difference is then reported as it stands
  function hd_ref_model decide(hd_ref_model proto, longint unsigned refused_inserts);
    hd_ref_model model;
    for (int round = 0; round < MAX_ROUNDS; round++) begin
      plan.delete();
      taken = 0;
      if (refused_inserts != 0 || full_flow.size() != 0) search(proto);
      model = run_once(proto, plan);
      if (refused_holds(proto, model) == 0) break;
    end
    notes.push_back($sformatf(
                    "%0d refused inserts and %0d without a place taken from the block (%0d flows searched, %0d by creation time), %0d model runs",
                    model.refusals,
                    model.fulls,
                    searched,
                    plan.size() - taken,
                    runs
                    ));
    return model;
  endfunction
endclass
