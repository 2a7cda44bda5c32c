// =============================================================================
// tb_top_reasm_attack.sv: benign flows beside 40% attack traffic
// =============================================================================

`timescale 1ns / 1ps

module tb_top_reasm_attack;
  hd_tb_harness #(.MAX_CYCLES(3_000_000)) h ();

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_reasm_test.svh"

  localparam string CASE_FILE = "dv/tests/cases/top_reasm_attack.txt";
  localparam real SHARE_MIN = 0.38;
  localparam real SHARE_MAX = 0.42;

  task automatic run();
    bytes_t frames[$];
    string lines[$];
    bit benign[bit [31:0]];
    bit attack[bit [31:0]];
    longint attack_bytes = 0;
    longint all_bytes = 0;
    int evictions = 0;
    real share;
    h.reset_dut();
    ref_start(12);

    if (!read_case_file(CASE_FILE, frames, lines)) sb.error({"cannot read ", CASE_FILE});
    case_flows(lines, "B", benign);
    case_flows(lines, "A", attack);

    // Offered at 100 Gb/s, with 24 bytes of FCS, preamble and gap a frame
    h.rx_line_rate = 1'b1;
    foreach (frames[i]) begin
      hd_ref_desc desc = ref_parse(frames[i], cfg);
      all_bytes += longint'(frames[i].size() + 24);
      if (attack.exists(desc.flow_id)) attack_bytes += longint'(frames[i].size() + 24);
      put(frames[i]);
    end

    // Frames are short, so STATUS.DRAINED and an empty frame store show the
    // end of the work, and a short quiet window is enough
    settle(1500);
    reasm_check(lines, 1'b1);
    check_capture(benign);

    // Benign flows never hold, so none of their frames may be refused
    foreach (model.expects[i]) begin
      hd_ref_desc desc = ref_parse(model.expects[i].data, cfg);
      if (benign.exists(desc.flow_id) && model.expects[i].note.substr(0, 7) == "not held") begin
        sb.error($sformatf("benign frame %0d %s", model.expects[i].id, model.expects[i].note));
      end
    end

    // Each release of held segments gives exactly one eviction record
    begin
      int per_flow[bit [31:0]];
      foreach (sb.got_events[e]) begin
        if (sb.got_events[e].hdr.kind != EVENT_EVICTION) continue;
        evictions++;
        per_flow[sb.got_events[e].hdr.flow_id]++;
      end
      foreach (per_flow[id]) begin
        if (per_flow[id] != 1) sb.error($sformatf("flow %08x: %0d eviction records", id, per_flow[id]));
      end
      if (evictions == 0) sb.error("no eviction record");
      if (evictions != model.seg.releases + model.seg.evictions_matched) begin
        sb.error($sformatf("%0d eviction records, %0d releases and %0d evictions in the model",
                           evictions, model.seg.releases, model.seg.evictions_matched));
      end
    end
    share = real'(attack_bytes) / real'(all_bytes);
    sb.note($sformatf(
            "attack share %.1f%% of %0d bytes offered, %0d eviction records (%0d at the watermark), peak %0d held chunks (model), %0d frames refused by the block, %0d ingress stall cycles",
            100.0 * share,
            all_bytes,
            evictions,
            model.seg.evictions_matched,
            model.seg.peak_chunks,
            model.seg.refusals,
            h.rx_stall_cycles
            ));
    if (share < SHARE_MIN || share > SHARE_MAX) sb.error("attack share outside 38% to 42%");
    if (h.rx_stall_cycles != 0) sb.error("ingress stalled");
    if (attack.size() == 0 || benign.size() == 0) sb.error("case file names no flows");
    ref_finish();
  endtask

  initial run();
endmodule
