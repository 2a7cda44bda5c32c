// =============================================================================
// tb_top_reset_held.sv: reset while segments are held and read back
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_reset_held;
  `HD_TOP_HARNESS(#(
      .MAX_CYCLES(4_000_000)
  ))

  `include "dv/top/tests/hd_ref_test.svh"

  localparam int CONNS = 16;
  localparam int STREAM_BYTES = 1200;

  hd_ref_conn conns  [CONNS];
  bytes_t     streams[CONNS][2];

  function automatic hd_ref_conn connection(int number, int round);
    hd_ref_pkt pkt = new();
    pkt.ipv6 = (number % 4 == 3);
    pkt.src = pkt.ipv6 ? {96'h2001_0DB8_0000_0000_0000_0080, 32'(number)} :
        128'(32'h0A80_0000 + number);
    pkt.dst = pkt.ipv6 ? {96'h2001_0DB8_0000_0000_0000_0081, 32'h1} : 128'(32'h0A81_0001);
    pkt.sport = 16'(33000 + number);
    pkt.dport = 16'd443;
    connection = new(pkt, 32'hFFFF_FC00 + 32'(391 * number + 7 * round), 32'h2200_0000 * 32'(round + 1));
  endfunction

  function automatic bytes_t slice(bytes_t data, int first, int count);
    bytes_t part;
    for (int i = 0; i < count; i++) part.push_back(data[first+i]);
    return part;
  endfunction

  // Held segments in both directions: three in the client's stream and two
  // in the server's, each with a literal, above a hole at the start
  task automatic hold_segments(int c);
    for (int k = 1; k < 4; k++) put(conns[c].data_at(0, slice(streams[c][0], 300 * k, 200), 300 * k));
    for (int k = 1; k < 3; k++) put(conns[c].data_at(1, slice(streams[c][1], 400 * k, 300), 400 * k));
  endtask

  task automatic fill_holes(int c);
    for (int k = 0; k < 4; k++) put(conns[c].data_at(0, slice(streams[c][0], 300 * k, 300), 300 * k));
    for (int k = 0; k < 3; k++) put(conns[c].data_at(1, slice(streams[c][1], 400 * k, 400), 400 * k));
  endtask

  task automatic start_round(int round);
    foreach (conns[c]) begin
      conns[c] = connection(c, round);
      for (int d = 0; d < 2; d++) begin
        streams[c][d] = ref_filler(STREAM_BYTES);
        foreach (automaton.patterns[d][i]) begin
          for (int k = 0; k < 4; k++) streams[c][d][300*k+150+i] = automaton.patterns[d][i];
        end
      end
      put(conns[c].syn());
      put(conns[c].syn_ack());
      put(conns[c].ack());
    end
  endtask

  task automatic run();
    hd_ref_traffic traffic;
    h.reset_dut();
    ref_start(10);

    // Every connection holds segments, half of them are being filled and
    // read back, and other flows' frames are in flight when the reset comes
    start_round(0);
    foreach (conns[c]) hold_segments(c);
    wait_rx();
    h.wait_cycles(3000);
    traffic = new(automaton, 4000);
    traffic.add_flows(20, 6, 1'b1);
    for (int c = 0; c < CONNS / 2; c++) fill_holes(c);
    begin
      bytes_t frame = traffic.next();
      while (frame.size() > 0) begin
        put(frame);
        frame = traffic.next();
      end
    end
    h.wait_cycles(400);
    h.reset_dut(6);
    h.rx_frames.delete();
    h.tx_frames.delete();
    sb.got_blocks.delete();
    sb.got_events.delete();
    phase++;
    ref_start(10);

    // The same tuples open again with new ISNs, hold and fill, and must be
    // scanned from their own starts, with no frame of before the reset
    start_round(1);
    foreach (conns[c]) hold_segments(c);
    wait_rx();
    h.wait_cycles(2000);
    foreach (conns[c]) fill_holes(c);
    foreach (conns[c]) begin
      conns[c].client_seq += 32'(STREAM_BYTES);
      put(conns[c].rst(0));
    end
    settle(1000);
    ref_check();
    if (counters[CNT_HELD_SEGMENTS] != longint'(5 * CONNS)) begin
      sb.error($sformatf("HELD_SEGMENTS %0d after the reset, %0d expected", counters[CNT_HELD_SEGMENTS],
                         5 * CONNS));
    end
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
