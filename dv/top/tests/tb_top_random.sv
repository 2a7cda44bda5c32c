// =============================================================================
// tb_top_random.sv: random mixed flows with backpressure and gaps
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_random;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(6_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"

  task automatic run();
    hd_ref_traffic traffic;
    bytes_t frame;
    h.reset_dut();
    h.tx_ready_pct = 70;
    h.rx_gap_pct   = 10;
    ref_start(12);

    traffic = new(automaton);
    traffic.add_flows(40, 10, 1'b1);
    traffic.add_flows(40, 6, 1'b0);
    frame = traffic.next();
    while (frame.size() > 0) begin
      put(frame);
      frame = traffic.next();
    end

    settle(1000);
    ref_check();
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
