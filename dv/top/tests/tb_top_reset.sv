// =============================================================================
// tb_top_reset.sv: reset in mid-traffic, then a clean start
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_reset;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(6_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"

  task automatic offer(hd_ref_traffic traffic);
    bytes_t frame = traffic.next();
    while (frame.size() > 0) begin
      put(frame);
      frame = traffic.next();
    end
  endtask

  task automatic run();
    hd_ref_traffic traffic;
    h.reset_dut();
    h.tx_ready_pct = 80;
    ref_start(10);

    // Traffic cut by resets at three depths
    for (int round = 0; round < 3; round++) begin
      traffic = new(automaton, 1000 * (round + 1));
      traffic.add_flows(30, 8, 1'b1);
      offer(traffic);
      h.wait_cycles(1500 + 2500 * round);
      h.reset_dut(4 + 3 * round);
      h.rx_frames.delete();
      h.tx_frames.delete();
      sb.got_blocks.delete();
      sb.got_events.delete();
      phase++;
      ref_start(10);
    end

    // Clean traffic after the last reset is checked in full
    traffic = new(automaton, 9000);
    traffic.add_flows(30, 8, 1'b1);
    offer(traffic);
    settle(1000);
    ref_check();
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
