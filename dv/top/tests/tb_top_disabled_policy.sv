// =============================================================================
// tb_top_disabled_policy.sv: frames of every class while the block is disabled
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_disabled_policy;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(1_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"

  localparam string CASE_FILE = "dv/tests/cases/top_malformed_policy.txt";
  localparam int VALID_FRAMES = 4;

  bytes_t picked[$];
  int picked_class[$];

  // The first frame of each error class, and the first valid frames
  function automatic void pick_frames(bytes_t frames[$], int classes[int]);
    int taken[int];
    foreach (frames[i]) begin
      int limit = (classes[i] == 0) ? VALID_FRAMES : 1;
      if (!taken.exists(classes[i])) taken[classes[i]] = 0;
      if (taken[classes[i]] >= limit) continue;
      taken[classes[i]]++;
      picked.push_back(frames[i]);
      picked_class.push_back(classes[i]);
    end
  endfunction

  // Frames of one setting, run through the model before the next setting
  task automatic run_phase(string what);
    int first = h.rx_frames.size();
    longint unsigned earlier[REF_COUNTERS];
    read_counters();
    earlier = counters;
    foreach (picked[i]) put(picked[i]);
    settle(1000);
    for (int i = first; i < h.rx_frames.size(); i++) void'(model.process(h.rx_frames[i]));
    read_counters();
    foreach (picked_class[i]) begin
      hd_ref_desc desc = ref_parse(picked[i], cfg);
      if (int'(desc.err) != picked_class[i]) begin
        sb.error($sformatf("%s: frame %0d parses as class %0d, case file gives %0d", what, i,
                           desc.err, picked_class[i]));
      end
    end
    sb.note($sformatf("%s: %0d frames, %0d sent, %0d dropped, %0d bypassed", what,
                      picked.size(), counters[CNT_TX_FRAMES] - earlier[CNT_TX_FRAMES],
                      counters[CNT_DROP_FRAMES] - earlier[CNT_DROP_FRAMES],
                      counters[CNT_BYPASS_FRAMES] - earlier[CNT_BYPASS_FRAMES]));
  endtask

  task automatic run();
    bytes_t frames[$];
    string lines[$];
    int classes[int];

    sb = new(h.test);
    if (!read_case_file(CASE_FILE, frames, lines)) sb.error({"cannot read ", CASE_FILE});
    foreach (lines[i]) begin
      int index;
      int value;
      if (lines[i][0] == "X" && $sscanf(lines[i], "X %d %d", index, value) == 2) begin
        classes[index] = value;
      end
    end
    pick_frames(frames, classes);

    h.reset_dut();
    cfg = new();
    cfg.min_ttl = 8'd5;
    cfg.err_drop = '0;
    cfg.disabled_drop = 1'b1;
    ref_start(10, 1'b0);
    run_phase("disabled, DISABLED_DROP set, ERR_DROP 0");

    cfg.disabled_drop = 1'b0;
    cfg.err_drop = 13'h1FFE;
    h.csr_write(CSR_POLICY, cfg.policy());
    h.csr_write(CSR_ERR_DROP, {19'd0, cfg.err_drop});
    run_phase("disabled, DISABLED_DROP clear, ERR_DROP 1 to 12");

    drain_rings();
    sb.check_egress(model, h.tx_frames);
    foreach (model.counters[n]) begin
      if (n inside {CNT_RX_FRAMES, CNT_TX_FRAMES, CNT_DROP_FRAMES, CNT_BYPASS_FRAMES,
                    CNT_RX_BYTES, CNT_TX_BYTES, CNT_LOOKUPS} && counters[n] != model.counters[n]) begin
        sb.error($sformatf("counter %0d = %0d, expected %0d", n, counters[n], model.counters[n]));
      end
    end
    sb.note($sformatf("%0d frames in, %0d out, ended at cycle %0d", h.rx_frames.size(),
                      h.tx_frames.size(), h.cycles));
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
