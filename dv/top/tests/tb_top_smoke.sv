// =============================================================================
// tb_top_smoke.sv: a few UDP and TCP flows end to end
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_smoke;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(3_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"

  task automatic run();
    hd_ref_pkt  udp [4];
    hd_ref_conn conn[3];
    h.reset_dut();
    ref_start(10);

    // UDP flows, one with each action class
    for (int f = 0; f < 4; f++) begin
      udp[f] = new();
      udp[f].src = 128'(32'h0A00_0100 + f);
      udp[f].dst = 128'(32'h0A00_0200);
      udp[f].sport = 16'(5000 + f);
      udp[f].dport = 16'd53;
    end
    for (int round = 0; round < 5; round++) begin
      for (int f = 0; f < 4; f++) begin
        hd_ref_pkt pkt = (round % 2) ? udp[f].reply() : udp[f].clone();
        pkt.payload = ref_filler(30 + 10 * round);
        if (round == 2) begin
          bytes_t literal = automaton.patterns[f+1];
          foreach (literal[i]) pkt.payload[5+i] = literal[i];
        end
        put(pkt.build());
      end
    end

    // TCP connections with a split pattern, one closed by FIN
    for (int c = 0; c < 3; c++) begin
      hd_ref_pkt pkt = new();
      pkt.src = {96'h2001_0DB8_0000_0000_0000_0000, 32'(c + 1)};
      pkt.dst = {96'h2001_0DB8_0000_0000_0000_0001, 32'h0000_0001};
      pkt.ipv6 = 1'b1;
      pkt.sport = 16'(40000 + c);
      pkt.dport = 16'd443;
      pkt.wscale = 7;
      conn[c] = new(pkt, 32'h1000_0000 * (c + 1), 32'hFFFF_FF00 + c);
      put(conn[c].syn());
      put(conn[c].syn_ack());
      put(conn[c].ack());
    end
    for (int c = 0; c < 3; c++) begin
      put(conn[c].data(0, {ref_filler(10), str_bytes("att")}));
      put(conn[c].data(0, {str_bytes("ack"), ref_filler(10)}));
      put(conn[c].data(1, ref_filler(100)));
    end
    put(conn[0].fin(0));
    put(conn[0].fin(1));
    put(conn[0].ack(0));

    settle(1000);
    ref_check();
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
