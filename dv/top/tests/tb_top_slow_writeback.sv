// =============================================================================
// tb_top_slow_writeback.sv: flows rejoin while slow write-backs are in flight
// =============================================================================

`timescale 1ns / 1ps

module tb_top_slow_writeback;
  hd_tb_harness #(.MAX_CYCLES(8_000_000)) h ();

  `include "dv/top/tests/hd_ref_test.svh"

  task automatic run();
    hd_ref_pkt flows[16];
    h.reset_dut();
    ref_start(10);

    // Memory answers take 2 to 3 us, so write-backs queue behind each other
    // while the same flows come back
    h.hbm_min_ns = 2000;
    h.hbm_max_ns = 3000;
    for (int f = 0; f < 16; f++) begin
      flows[f] = new();
      flows[f].ipv6 = f[0];
      flows[f].src = {96'h2001_0DB8_0000_0000_0000_0020, 32'(f)};
      flows[f].dst = {96'h2001_0DB8_0000_0000_0000_0021, 32'h1};
      if (!f[0]) flows[f].src = 128'(32'h0A20_0000 + f);
      if (!f[0]) flows[f].dst = 128'(32'h0A21_0001);
      flows[f].sport = 16'(3000 + f);
      flows[f].dport = 16'd3001;
    end
    for (int n = 0; n < 240; n++) begin
      int f = $urandom_range(0, 15);
      hd_ref_pkt pkt = $urandom_range(0, 1) ? flows[f].reply() : flows[f].clone();
      pkt.payload = ref_filler($urandom_range(10, 300));
      if (n % 23 == 0) pkt.payload = {pkt.payload, automaton.patterns[0]};
      put(pkt.build());
      wait_rx();
      h.wait_cycles($urandom_range(0, 2500));
    end

    settle(12000);
    ref_check();
    ref_finish();
  endtask

  initial run();
endmodule
