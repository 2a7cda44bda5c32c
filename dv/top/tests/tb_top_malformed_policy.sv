// =============================================================================
// tb_top_malformed_policy.sv: broken copies of live frames under ERR_DROP
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_malformed_policy;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(6_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"

  localparam string CASE_FILE = "dv/tests/cases/top_malformed_policy.txt";

  task automatic run();
    bytes_t frames[$];
    string lines[$];
    int classes[int];
    bit [12:0] setting_at[int];
    bit [12:0] setting_of_id[int];
    int forwarded[ERR_CLASSES];
    int dropped[ERR_CLASSES];
    int first_id;

    sb = new(h.test);
    if (!read_case_file(CASE_FILE, frames, lines)) sb.error({"cannot read ", CASE_FILE});
    foreach (lines[i]) begin
      int index;
      int value;
      if (lines[i][0] == "X" && $sscanf(lines[i], "X %d %d", index, value) == 2) begin
        classes[index] = value;
      end else if (lines[i][0] == "S" && $sscanf(lines[i], "S %d %h", index, value) == 2) begin
        setting_at[index] = 13'(value);
      end
    end
    if (frames.size() == 0 || classes.size() != frames.size() || !setting_at.exists(0)) begin
      sb.error($sformatf("case file: %0d frames, %0d classes, %0d settings", frames.size(),
                         classes.size(), setting_at.size()));
      ref_finish();
      return;
    end

    h.reset_dut();
    cfg = new();
    cfg.min_ttl  = 8'd5;
    cfg.err_drop = setting_at[0];
    ref_start(10);
    first_id = next_id;

    // Frames in file order; a new ERR_DROP is written only between settled
    // phases, so every frame meets exactly one setting
    foreach (frames[i]) begin
      if (i > 0 && setting_at.exists(i)) begin
        settle(1000);
        h.csr_write(CSR_ERR_DROP, {19'd0, setting_at[i]});
      end
      if (setting_at.exists(i)) setting_of_id[next_id] = setting_at[i];
      put(frames[i]);
    end
    settle(1000);

    // Model run with the setting of each phase; its parser must give the
    // generator's class for every frame
    foreach (h.rx_frames[i]) begin
      hd_frame frame = h.rx_frames[i];
      int index = frame.id - first_id;
      hd_err_e err;
      if (setting_of_id.exists(frame.id)) cfg.err_drop = setting_of_id[frame.id];
      err = ref_parse(frame.data, cfg).err;
      if (!classes.exists(index) || int'(err) != classes[index]) begin
        sb.error($sformatf("frame %0d: model class %0d, generator class %0d", index, int'(err),
                           classes.exists(index) ? classes[index] : -1));
      end
      if (err != ERR_NONE) begin
        if (cfg.err_drop[err]) dropped[err]++;
        else forwarded[err]++;
      end
      void'(model.process(frame));
    end
    if (h.rx_frames.size() != frames.size()) begin
      sb.error($sformatf("%0d frames accepted of %0d", h.rx_frames.size(), frames.size()));
    end
    for (int n = 1; n < ERR_CLASSES; n++) begin
      sb.note($sformatf("class %0d: %0d forwarded, %0d dropped", n, forwarded[n], dropped[n]));
      if (forwarded[n] == 0 || dropped[n] == 0) begin
        sb.error($sformatf("class %0d not sent under both settings", n));
      end
    end

    ref_compare();
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
