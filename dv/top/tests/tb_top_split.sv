// =============================================================================
// tb_top_split.sv: literals cut across 2 to 4 segments, interleaved
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_split;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(6_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"

  task automatic run();
    bytes_t frames[$];
    string lines[$];
    hd_ref_traffic background;
    int want_hits = 0;
    h.reset_dut();
    h.tx_ready_pct = 85;
    ref_start(12);

    // The generated flows in their interleaved order, with UDP flows of
    // their own between them
    if (!read_case_file("dv/tests/cases/top_split.txt", frames, lines)) begin
      sb.error("cannot read dv/tests/cases/top_split.txt");
    end
    foreach (lines[i]) if (lines[i][0] == "H") want_hits++;
    background = new(automaton, 5000);
    background.tcp_pct = 0;
    background.add_flows(100, 5);
    foreach (frames[i]) begin
      put(frames[i]);
      if (i % 3 == 0) put(background.next());
    end

    settle(4000);
    ref_check();

    // The model's hits for the generated flows equal the generator's own
    // scan, which the model self-test checks frame by frame
    sb.note($sformatf("generator expects %0d hits in the cut flows", want_hits));
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
