// =============================================================================
// tb_top_fast_open.sv: SYN payloads removed, sent again and scanned
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_fast_open;
  `HD_TOP_HARNESS(#(
      .MAX_CYCLES(3_000_000)
  ))

  `include "dv/top/tests/hd_ref_test.svh"

  localparam int CONNS = 5;

  hd_ref_conn conns[CONNS];
  int processed = 0;

  function automatic hd_ref_conn connection(int number, bit ipv6);
    hd_ref_pkt pkt = new();
    pkt.ipv6 = ipv6;
    pkt.src = ipv6 ? {96'h2001_0DB8_0000_0000_0000_0050, 32'(number)} :
        128'(32'h0A50_0000 + number);
    pkt.dst = ipv6 ? {96'h2001_0DB8_0000_0000_0000_0051, 32'h1} : 128'(32'h0A51_0001);
    pkt.sport = 16'(30000 + number);
    pkt.dport = 16'd443;
    pkt.wscale = (number % 2 == 0) ? 6 : -1;
    connection = new(pkt, 32'hFFFF_FFF0 + 32'(number), 32'h4000_0000 * 32'(number + 1));
  endfunction

  bytes_t requests[CONNS];

  // Request of a Fast Open client, with a literal that a scan of the SYN
  // would find, the same bytes each time it is sent
  function automatic bytes_t request(int number);
    if (requests[number].size() == 0) begin
      bytes_t literal = automaton.patterns[number%automaton.patterns.size()];
      requests[number] = ref_filler(40 + 10 * number);
      foreach (literal[i]) requests[number][7+i] = literal[i];
    end
    return requests[number];
  endfunction

  // The model takes the frames accepted so far, so that the policy
  // written next applies only to later frames
  task automatic model_so_far();
    while (processed < h.rx_frames.size()) begin
      void'(model.process(h.rx_frames[processed]));
      processed++;
    end
  endtask

  task automatic run();
    h.reset_dut();
    ref_start(10);
    foreach (conns[c]) conns[c] = connection(c, c % 2 == 1);

    // Fast Open: the payload rides on the SYN, leaves without it, and the
    // client sends it again after the handshake (seq wraps past 2^32)
    for (int c = 0; c < 2; c++) begin
      put(conns[c].segment(0, 8'h02, request(c), conns[c].client_isn, 0));
      conns[c].client_seq = conns[c].client_isn + 1;
      put(conns[c].syn_ack());
      put(conns[c].ack());
      put(conns[c].data(0, request(c)));
      put(conns[c].data(1, {ref_filler(20), automaton.patterns[2]}));
    end

    // A SYN-ACK with payload: removed, not scanned, and the server's bytes
    // are scanned from offset 0 once it sends them in order
    put(conns[2].syn());
    put(conns[2].segment(1, 8'h12, request(2), conns[2].server_isn, conns[2].client_seq));
    conns[2].server_seq = conns[2].server_isn + 1;
    put(conns[2].ack());
    put(conns[2].data(1, request(2)));

    // Data above the scan point before the handshake completes is dropped,
    // and the same bytes after it are held and scanned
    put(conns[3].syn());
    put(conns[3].syn_ack());
    put(conns[3].data_at(0, request(3), 30));
    put(conns[3].ack());
    put(conns[3].data_at(0, request(3), 30));
    put(conns[3].data_at(0, ref_filler(30), 0));
    conns[3].client_seq += 32'(30 + request(3).size());
    put(conns[3].data(0, ref_filler(12)));
    settle(1000);
    model_so_far();

    // SYN payload dropped by policy; the client falls back to a SYN
    // without payload and sends its request after the handshake
    cfg.syn_data_verdict = VERDICT_DROP;
    h.csr_write(CSR_POLICY, cfg.policy());
    put(conns[4].segment(0, 8'h02, request(4), conns[4].client_isn, 0));
    put(conns[4].syn());
    put(conns[4].syn_ack());
    put(conns[4].ack());
    put(conns[4].data(0, request(4)));
    put(conns[4].fin(0));
    put(conns[4].fin(1));
    put(conns[4].ack(0));
    settle(1000);
    model_so_far();

    ref_compare();
    if (model.counters[INDEX_SYN_DATA] != 4 || model.counters[INDEX_EARLY_DATA_DROPS] != 1) begin
      sb.error($sformatf("model: SYN_DATA %0d and EARLY_DATA_DROPS %0d, the stimulus has 4 and 1",
                         model.counters[INDEX_SYN_DATA], model.counters[INDEX_EARLY_DATA_DROPS]));
    end
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
