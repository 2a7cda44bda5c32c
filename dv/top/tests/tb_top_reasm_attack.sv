// =============================================================================
// tb_top_reasm_attack.sv: benign flows beside 40% attack traffic
// =============================================================================

`timescale 1ns / 1ps

bind hd_tb_harness hd_tb_preload u_preload (.clk(clk));

module tb_top_reasm_attack;
  hd_tb_harness #(.MAX_CYCLES(20_000_000)) h ();

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_table_test.svh"
  `include "dv/top/tests/hd_reasm_test.svh"
  `include "dv/top/tests/hd_ret_test.svh"

  // 10,000 preloaded flows hold one segment each, 200 bytes above their
  // scan points, beside the generated benign and attack connections. The
  // segment region is cut to 8,192 chunks with a watermark of 512, so the
  // holes reach it and the largest holders are evicted during the run.
  localparam string CASE_FILE = "dv/tests/cases/top_reasm_attack.txt";
  localparam int CLEAR_BUCKET_BITS = 10;
  localparam int TABLE_BUCKET_BITS = 15;
  localparam int HOLDERS = 10_000;
  localparam int PRELOADED = 10_200;
  localparam int HOLE_BYTES = 200;
  localparam int SEGMENT_CHUNKS = 8192;
  localparam int WATERMARK = 512;
  localparam real SHARE_MIN = 0.38;
  localparam real SHARE_MAX = 0.42;
  localparam longint RETAIN_PAGES_RESET = 64'd1 << 20;

  int holder_flows[$];

  // One 62 B segment of preloaded flow n above its scan point
  function automatic bytes_t hole_segment(int n);
    hd_ref_flow flow = preload.context_of(n);
    hd_ref_conn conn = new(preload.endpoints(n), flow.dirs[0].isn, flow.dirs[1].isn);
    return conn.segment(0, 8'h18, ref_filler(8), flow.dirs[0].next_seq + 32'(HOLE_BYTES),
                        flow.dirs[1].next_seq);
  endfunction

  task automatic run();
    bytes_t frames[$];
    bytes_t holes[$];
    string lines[$];
    bit benign[bit [31:0]];
    bit attack[bit [31:0]];
    longint attack_bytes = 0;
    longint all_bytes = 0;
    int evictions = 0;
    int next_case = 0;
    int next_hole = 0;
    real share;

    h.reset_dut();
    h.wait_cycles(4);
    h.csr_write(REG_SEGMENT_CHUNKS, SEGMENT_CHUNKS);
    h.csr_write(REG_SEGMENT_WATERMARK, WATERMARK);
    ref_start(CLEAR_BUCKET_BITS, 1'b0);

    // The retained copy runs at its reset settings, and an evicted flow's
    // segments below its new scan point meet it
    model.retain = retain_model(RETAIN_WINDOW_MAX, RETAIN_PAGES_RESET);
    resize_table(TABLE_BUCKET_BITS);
    preload_records(PRELOADED, 1'b1, 0, 0);
    if (preload.placed.size() < HOLDERS) sb.error("fewer than 10,000 flows preloaded");

    if (!read_case_file(CASE_FILE, frames, lines)) sb.error({"cannot read ", CASE_FILE});
    case_flows(lines, "B", benign);
    case_flows(lines, "A", attack);
    for (int i = 0; i < HOLDERS && i < preload.placed.size(); i++) begin
      int n = preload.placed[i];
      holder_flows.push_back(n);
      holes.push_back(hole_segment(n));
      attack[preload.describe(n).flow_id] = 1'b1;
    end
    check_preload_key(holder_flows[0], holes[0]);
    model_preloaded(holder_flows);

    // Offered at 100 Gb/s, the held segments spread evenly among the case's
    // frames, each frame counted with 24 bytes of FCS, preamble and gap
    h.csr_write(CSR_CTRL, 32'd1);
    cfg.enable = 1'b1;
    h.rx_line_rate = 1'b1;
    while (next_case < frames.size() || next_hole < holes.size()) begin
      bytes_t frame;
      hd_ref_desc desc;
      bit take_hole = next_case >= frames.size() ||
          (next_hole < holes.size() &&
           longint'(next_hole) * longint'(frames.size()) <= longint'(next_case) * longint'(holes.size()));
      frame = take_hole ? holes[next_hole++] : frames[next_case++];
      desc = ref_parse(frame, cfg);
      all_bytes += longint'(frame.size() + 24);
      if (attack.exists(desc.flow_id)) attack_bytes += longint'(frame.size() + 24);
      put(frame);
    end
    wait_rx(2_000_000);
    h.rx_line_rate = 1'b0;

    settle(2000, 2_000_000);
    reasm_check(lines, 1'b1);
    check_retain_counters();
    check_capture(benign);

    // Benign flows never hold, so none of their frames may be refused
    foreach (model.expects[i]) begin
      hd_ref_desc desc = ref_parse(model.expects[i].data, cfg);
      if (benign.exists(desc.flow_id) && model.expects[i].note.substr(0, 7) == "not held") begin
        sb.error($sformatf("benign frame %0d %s", model.expects[i].id, model.expects[i].note));
      end
    end

    // Each release and each eviction of held segments gives exactly one
    // eviction record, and none names a benign flow. A flow that holds again
    // after an eviction can be evicted again, so a flow may have several.
    begin
      int per_flow[bit [31:0]];
      foreach (sb.got_events[e]) begin
        if (sb.got_events[e].hdr.kind != EVENT_EVICTION) continue;
        evictions++;
        per_flow[sb.got_events[e].hdr.flow_id]++;
      end
      foreach (per_flow[id]) begin
        if (benign.exists(id)) sb.error($sformatf("eviction record of benign flow %08x", id));
      end
      if (evictions != model.seg.releases + model.seg.evictions_matched) begin
        sb.error($sformatf("%0d eviction records, %0d releases and %0d evictions in the model",
                           evictions, model.seg.releases, model.seg.evictions_matched));
      end
      if (model.seg.evictions_matched == 0) sb.error("no eviction at the watermark");
    end
    share = real'(attack_bytes) / real'(all_bytes);
    $display("%s: attack share %.1f%% of %0d bytes offered, %0d attack flows (%0d preloaded holders), %0d eviction records (%0d at the watermark), peak %0d held chunks (model), %0d frames refused by the block, %0d ingress stall cycles",
             h.test, 100.0 * share, all_bytes, attack.size(), holder_flows.size(),
             evictions, model.seg.evictions_matched, model.seg.peak_chunks, model.seg.refusals,
             h.rx_stall_cycles);
    if (share < SHARE_MIN || share > SHARE_MAX) sb.error("attack share outside 38% to 42%");
    if (h.rx_stall_cycles != 0) sb.error("ingress stalled");
    if (attack.size() == 0 || benign.size() == 0) sb.error("case file names no flows");
    ref_finish();
  endtask

  initial run();
endmodule
