// =============================================================================
// tb_top_rejoin.sv: a second frame in every cycle of an insert and a delete
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_rejoin;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(8_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"

  localparam int SWEEP = 260;

  task automatic run();
    h.reset_dut();
    ref_start(11);

    // Insert: a new UDP flow's first frame, then its second after gap
    // cycles; the sweep spans the write-back from its command to its result
    for (int gap = 0; gap < SWEEP; gap++) begin
      hd_ref_pkt pkt = new();
      pkt.src = 128'(32'h0A10_0000 + gap);
      pkt.dst = 128'(32'h0A11_0001);
      pkt.sport = 16'(10000 + gap);
      pkt.dport = 16'd9999;
      pkt.payload = ref_filler(24);
      put(pkt.build());
      wait_rx();
      h.wait_cycles(gap);
      pkt.payload = {ref_filler(gap % 13), automaton.patterns[2]};
      put(pkt.reply().build());
      pkt = pkt.reply();
      pkt.payload = {ref_filler(gap % 13), automaton.patterns[2]};
      put(pkt.build());
    end
    settle(1000);

    // Delete: a connection closes, and a late ACK follows after gap cycles
    for (int gap = 0; gap < SWEEP; gap += 2) begin
      hd_ref_pkt  pkt = new();
      hd_ref_conn conn;
      pkt.src = 128'(32'h0A12_0000 + gap);
      pkt.dst = 128'(32'h0A13_0001);
      pkt.sport = 16'(20000 + gap);
      pkt.dport = 16'd80;
      conn = new(pkt, 32'h0100_0000 + gap, 32'h8000_0000 - gap);
      put(conn.syn());
      put(conn.syn_ack());
      put(conn.ack());
      put(conn.data(0, ref_filler(50)));
      wait_rx();
      h.wait_cycles(600);
      put(conn.fin(0));
      put(conn.fin(1));
      put(conn.ack(0));
      wait_rx();
      h.wait_cycles(gap);
      put(conn.ack(1));
    end

    settle(1000);
    ref_check();
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
