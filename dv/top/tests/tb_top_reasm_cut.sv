// =============================================================================
// tb_top_reasm_cut.sv: literals cut at every byte, held and read back
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_reasm_cut;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(3_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_reasm_test.svh"

  localparam string CASE_FILE = "dv/tests/cases/top_reasm_cut.txt";

  task automatic run();
    bytes_t frames[$];
    string lines[$];
    bit benign[bit [31:0]];
    h.reset_dut();
    h.tx_ready_pct = 90;
    ref_start(12);

    if (!read_case_file(CASE_FILE, frames, lines)) sb.error({"cannot read ", CASE_FILE});
    case_flows(lines, "B", benign);
    foreach (frames[i]) put(frames[i]);

    // Frames are short, so STATUS.DRAINED and an empty frame store show the
    // end of the work, and a short quiet window is enough
    settle(1500);
    reasm_check(lines);
    check_capture(benign);
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
