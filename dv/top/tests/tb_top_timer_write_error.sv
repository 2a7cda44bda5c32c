// =============================================================================
// tb_top_timer_write_error.sv: timer block write error under expiring flows
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_timer_write_error;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(1_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_timer_error_test.svh"

  task automatic run();
    timer_start();
    // The first timer region write after the fourth flow, a whole block of
    // seven entries, fails once. The later flows come 40 cycles apart, and
    // enough of them share a tick to complete that block.
    for (int f = 0; f < 4; f++) timer_flow(f);
    wait_rx();
    timer_arm_write = 1'b1;
    for (int f = 4; f < TIMER_FLOWS; f++) begin
      timer_flow(f);
      h.wait_cycles(40);
    end
    wait_rx();
    h.wait_cycles(TIMER_IDLE_CYCLES);
    if (timer_arm_write) sb.error("no timer region write after the fourth flow");
    timer_check(MEMERR_HBM_WRITE);
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
