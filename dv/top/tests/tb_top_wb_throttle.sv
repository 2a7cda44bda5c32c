// =============================================================================
// tb_top_wb_throttle.sv: flows rejoin while the HBM write port is held
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_wb_throttle;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(4_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"

  localparam int CONNS = 12;
  localparam int ROUNDS = 160;

  bit throttle = 1'b0;

  // The memory takes no request for 200 to 600 cycles at a time and then
  // opens for 10 to 60, so write-backs wait in front of the write port
  initial begin
    forever begin
      wait (throttle);
      while (throttle) begin
        h.hbm_ready_pct = 0;
        h.wait_cycles($urandom_range(200, 600));
        h.hbm_ready_pct = 100;
        h.wait_cycles($urandom_range(10, 60));
      end
    end
  end

  task automatic run();
    hd_ref_conn conns[CONNS];
    h.reset_dut();
    ref_start(10);

    for (int c = 0; c < CONNS; c++) begin
      hd_ref_pkt pkt = new();
      pkt.ipv6 = (c % 3 == 0);
      pkt.src = pkt.ipv6 ? {96'h2001_0DB8_0000_0000_0000_0030, 32'(c)} : 128'(32'h0A80_0000 + c);
      pkt.dst = pkt.ipv6 ? {96'h2001_0DB8_0000_0000_0000_0031, 32'h1} : 128'(32'h0A81_0001);
      pkt.sport = 16'(12000 + c);
      pkt.dport = 16'd443;
      pkt.wscale = (c % 2 == 0) ? 3 : -1;
      conns[c] = new(pkt, $urandom, $urandom);
      put(conns[c].syn());
      put(conns[c].syn_ack());
      put(conns[c].ack());
      put(conns[c].data(0, ref_filler(64)));
    end
    settle(1000);

    // A data segment, then after 0 to 400 cycles one or two pure ACKs of the
    // same flow: each ACK rejoins the cell while its write-back waits
    throttle = 1'b1;
    for (int n = 0; n < ROUNDS; n++) begin
      int c = $urandom_range(0, CONNS - 1);
      bit from_server = $urandom_range(0, 1);
      bytes_t payload = ref_filler($urandom_range(1, 200));
      if (n % 17 == 0) payload = {payload, automaton.patterns[n%automaton.patterns.size()]};
      put(conns[c].data(from_server, payload));
      wait_rx(400_000);
      h.wait_cycles($urandom_range(0, 400));
      put(conns[c].ack(!from_server));
      if ($urandom_range(0, 2) == 0) begin
        h.wait_cycles($urandom_range(0, 60));
        put(conns[c].ack(from_server));
      end
      wait_rx(400_000);
      h.wait_cycles($urandom_range(0, 100));
    end
    throttle = 1'b0;
    h.wait_cycles(700);
    h.hbm_ready_pct = 100;

    settle(2000, 1_000_000);
    ref_check();
    sb.note($sformatf("%0d of %0d lookups joined a resident cell", counters[CNT_CELL_HITS],
                      counters[CNT_LOOKUPS]));
    if (counters[CNT_CELL_HITS] == 0) sb.error("no frame joined a resident cell");
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
