// =============================================================================
// tb_top_timer_read_error.sv: timer block read error under expiring flows
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_timer_read_error;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(1_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_timer_error_test.svh"

  task automatic run();
    timer_start();
    for (int f = 0; f < TIMER_FLOWS; f++) timer_flow(f);
    wait_rx();

    // The next block read fails four times in a row, which gives up the
    // block with an error record of reason 6
    timer_read_failures = 4;
    h.wait_cycles(TIMER_IDLE_CYCLES);
    if (timer_read_failures != 0) sb.error("no timer block read after the flows");
    timer_check(MEMERR_TIMER_LOST);
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
