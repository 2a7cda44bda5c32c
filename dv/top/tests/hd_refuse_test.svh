// =============================================================================
// hd_refuse_test.svh: model run with the block's refused inserts
// =============================================================================

// Included after hd_ref_test.svh

// Records of every flow of the accepted frames, from its candidate slots
task automatic read_table_view(hd_ref_table_view view);
  foreach (h.rx_frames[i]) begin
    hd_ref_desc desc = ref_parse(h.rx_frames[i].data, cfg);
    int slots[$];
    if (desc.err != ERR_NONE || view.copies.exists(desc.key_text)) continue;
    slots = '{2 * desc.bucket1, 2 * desc.bucket1 + 1, 2 * desc.bucket2, 2 * desc.bucket2 + 1};
    if (desc.bucket1 == desc.bucket2) slots = slots[0:1];
    view.copies[desc.key_text] = 0;
    foreach (slots[s]) begin
      bit [511:0] key_line;
      bit same_key = 1'b1;
      h.hbm_read_line(40'(slot_addr(slots[s])), key_line);
      foreach (desc.key[j]) if (key_line[8*(KEY_LAST_BYTE-j)+:8] != desc.key[j]) same_key = 1'b0;
      if (!key_line[8*KEY_VALID] || !same_key) continue;
      view.copies[desc.key_text]++;
      view.key_line[desc.key_text] = key_line;
      h.hbm_read_line(40'(slot_addr(slots[s]) + 64), view.state_line[desc.key_text]);
    end
  end
endtask

// The rings must be drained first. The model set up by the test is the
// prototype of every run, and the model of the block's decisions replaces it.
task automatic refusal_run_model(longint unsigned end_ns = 0);
  hd_ref_table_view view = new();
  hd_ref_refusals   refusals;
  read_table_view(view);
  read_counters();
  refusals = new(h.rx_frames, h.tx_frames, sb.got_blocks, sb.got_events, view, cfg);
  refusals.end_ns = end_ns;
  model = refusals.decide(model, counters[CNT_REFUSED_INSERTS]);
  foreach (refusals.notes[i]) sb.note({"model: ", refusals.notes[i]});
  foreach (sb.got_events[e]) begin
    if (sb.got_events[e].hdr.kind == EVENT_TABLE_FULL) begin
      sb.note($sformatf("table-full record of flow %08x", sb.got_events[e].hdr.flow_id));
    end
  end
  sb.note(
      $sformatf(
      "REFUSED_INSERTS %0d, %0d taken by the model", counters[CNT_REFUSED_INSERTS], model.refusals
      ));
endtask

task automatic refusal_check();
  drain_rings();
  refusal_run_model();
  ref_compare();
endtask
