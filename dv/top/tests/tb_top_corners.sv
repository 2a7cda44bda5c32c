// =============================================================================
// tb_top_corners.sv: last reference, waiting context and equal flow IDs
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_corners;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(6_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"

  function automatic hd_ref_pkt udp_flow(int number);
    hd_ref_pkt pkt = new();
    pkt.src   = 128'(32'h0A0B_0000 + number);
    pkt.dst   = 128'(32'h0A0C_0001);
    pkt.sport = 16'(9000 + number);
    pkt.dport = 16'd4789;
    return pkt;
  endfunction

  task automatic run();
    bytes_t collide[$];
    string lines[$];
    hd_ref_pkt pkt;
    h.reset_dut();
    ref_start(10);

    // Pairs of frames of one flow, the second after a gap that sweeps the
    // cycle in which the first frame's reference returns. Each pair drains
    // before the next, so the cell never nears its reference cap.
    pkt = udp_flow(0);
    for (int gap = 0; gap < 360; gap += 3) begin
      hd_ref_pkt first = pkt.clone();
      hd_ref_pkt second = pkt.reply();
      first.payload = ref_filler(18 + gap % 40);
      second.payload = ref_filler(18 + gap % 23);
      if (gap % 51 == 6) second.payload = {second.payload, automaton.patterns[0]};
      put(first.build());
      wait_rx();
      h.wait_cycles(gap);
      put(second.build());
      wait_rx();
      h.wait_cycles(700);
    end
    settle(1000);

    // A second frame while the first waits on its context read
    h.hbm_min_ns = 350;
    h.hbm_max_ns = 400;
    for (int f = 1; f <= 8; f++) begin
      pkt = udp_flow(f);
      pkt.payload = ref_filler(30);
      put(pkt.build());
    end
    settle(1000);
    for (int f = 1; f <= 8; f++) begin
      pkt = udp_flow(f);
      for (int n = 0; n < 3; n++) begin
        pkt.payload = ref_filler(30 + n);
        put(pkt.build());
      end
    end
    settle(1000);

    // Two keys with equal flow ID, so equal bucket1
    h.hbm_min_ns = 150;
    h.hbm_max_ns = 400;
    if (!read_case_file("dv/tests/cases/top_collide.txt", collide, lines)) begin
      sb.error("cannot read dv/tests/cases/top_collide.txt");
    end
    foreach (collide[i]) begin
      put(collide[i]);
      wait_rx();
      h.wait_cycles(300 * (i % 2));
    end

    settle(1000);
    ref_check();
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
