// =============================================================================
// tb_top_synack_ack.sv: SYN-ACKs past the ISN plus one, repeated SYN-ACKs
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_synack_ack;
  `HD_TOP_HARNESS(#(
      .MAX_CYCLES(3_000_000)
  ))

  `include "dv/top/tests/hd_ref_test.svh"

  localparam int CONNS = 4;

  hd_ref_conn conns[CONNS];

  function automatic hd_ref_conn connection(int number);
    hd_ref_pkt pkt = new();
    pkt.ipv6 = (number == 3);
    pkt.src = pkt.ipv6 ? {96'h2001_0DB8_0000_0000_0000_0060, 32'(number)} :
        128'(32'h0A60_0000 + number);
    pkt.dst = pkt.ipv6 ? {96'h2001_0DB8_0000_0000_0000_0061, 32'h1} : 128'(32'h0A61_0001);
    pkt.sport = 16'(31000 + number);
    pkt.dport = 16'd80;
    connection = new(pkt, 32'h1000_0000 * 32'(number + 1), 32'hFFFF_FF80 + 32'(number));
  endfunction

  function automatic bytes_t with_literal(int number);
    bytes_t data = ref_filler(60);
    bytes_t literal = automaton.patterns[number%automaton.patterns.size()];
    foreach (literal[i]) data[20+i] = literal[i];
    return data;
  endfunction

  task automatic run();
    h.reset_dut();
    ref_start(10);
    foreach (conns[c]) conns[c] = connection(c);

    // A SYN-ACK acknowledging one byte more, then two more, is dropped with
    // an alert, and the right one completes the handshake
    put(conns[0].syn());
    put(conns[0].segment(1, 8'h12, '{}, conns[0].server_isn, conns[0].client_isn + 2));
    put(conns[0].segment(1, 8'h12, '{}, conns[0].server_isn, conns[0].client_isn + 3));
    put(conns[0].syn_ack());
    put(conns[0].ack());
    put(conns[0].data(0, with_literal(0)));
    put(conns[0].data(1, with_literal(1)));

    // A Fast Open SYN of 60 bytes, a SYN-ACK that acknowledges them (the
    // responder can't have received them through the block), then the
    // SYN-ACK of the ISN plus one
    begin
      bytes_t request = with_literal(1);
      put(conns[1].segment(0, 8'h02, request, conns[1].client_isn, 0));
      conns[1].client_seq = conns[1].client_isn + 1;
      put(conns[1].segment(1, 8'h12, '{}, conns[1].server_isn, conns[1].client_isn + 61));
      put(conns[1].syn_ack());
      put(conns[1].ack());
      put(conns[1].data(0, request));
    end

    // Two SYN-ACKs with different ISNs, both acknowledging the ISN plus one:
    // the later ISN is the responder's, and the server's data from it is
    // scanned from offset 0
    put(conns[2].syn());
    put(conns[2].syn_ack());
    conns[2].server_isn += 32'h0001_0000;
    put(conns[2].syn_ack());
    put(conns[2].ack());
    put(conns[2].data(1, with_literal(2)));
    put(conns[2].data(0, with_literal(3)));

    // The same over IPv6, with the wrong SYN-ACK 255 bytes past
    put(conns[3].syn());
    put(conns[3].segment(1, 8'h12, '{}, conns[3].server_isn, conns[3].client_isn + 32'h100));
    put(conns[3].syn_ack());
    put(conns[3].ack());
    put(conns[3].data(1, with_literal(4)));
    settle(1000);

    ref_check();
    if (model.counters[INDEX_SYNACK_DROPS] != 4) begin
      sb.error($sformatf("model: SYNACK_DROPS %0d, the stimulus has 4",
                         model.counters[INDEX_SYNACK_DROPS]));
    end
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
