// =============================================================================
// tb_top_ret_horizon.sv: release by RETAIN_AGE under a far longer timeout
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_ret_horizon;
  `HD_TOP_HARNESS(#(
      .MAX_CYCLES(3_000_000)
  ))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_ret_test.svh"

  // RETAIN_AGE of 2 units is 32 ticks of 512 ns, and the horizon is the
  // same 32 ticks. TIMEOUT_EST of 300,000 units of 1,024 ns is 0.31 s, far
  // past the run. The UDP timeout of 60 units is about four horizons.
  localparam int unsigned TICK = 512;
  localparam int unsigned AGE_UNITS = 2;
  localparam int unsigned HORIZON_TICKS = 32;
  localparam int unsigned EST_UNITS = 300_000;
  localparam int unsigned UDP_UNITS = 60;
  localparam int CONNS = 6;
  localparam int UDP_FLOWS = 4;
  localparam int STALE_BYTES = 300;

  hd_ref_conn conns[CONNS];
  bytes_t     streams[CONNS];

  function automatic bytes_t client_data(int c, int first, int count);
    bytes_t payload;
    for (int i = 0; i < count; i++) payload.push_back(streams[c][first+i]);
    return conns[c].segment(0, 8'h18, payload, conns[c].client_isn + 1 + 32'(first),
                            conns[c].server_isn + 1);
  endfunction

  task automatic run();
    longint unsigned due = 0;
    h.reset_dut();
    retain_setup(RETAIN_WINDOW_MAX, 1024, AGE_UNITS);
    ref_start(10);
    h.csr_write(CSR_TIMEOUT_EST, EST_UNITS);
    h.csr_write(CSR_TIMEOUT_CLOSING, EST_UNITS);
    h.csr_write(CSR_TIMEOUT_CLOSED, EST_UNITS);
    h.csr_write(CSR_TIMEOUT_UDP, UDP_UNITS);
    h.csr_write(REG_WHEEL_HORIZON, HORIZON_TICKS);
    h.csr_write(CSR_TICK_NS, TICK);
    model.age = new(TICK);
    model.age.timeout_est = EST_UNITS;
    model.age.timeout_closing = EST_UNITS;
    model.age.timeout_closed = EST_UNITS;
    model.age.timeout_udp = UDP_UNITS;
    model.retain = retain_model(RETAIN_WINDOW_MAX, 1024, AGE_UNITS, TICK);

    // Connections whose first 300 bytes are never acknowledged, the last
    // two from 100 bytes below 2^32
    foreach (conns[c]) begin
      hd_ref_pkt pkt = new();
      pkt.ipv6 = (c % 3 == 2);
      pkt.src = pkt.ipv6 ? {96'h2001_0DB8_0000_0000_0000_0070, 32'(c)} : 128'(32'h0A70_0000 + c);
      pkt.dst = pkt.ipv6 ? {96'h2001_0DB8_0000_0000_0000_0071, 32'h1} : 128'(32'h0A71_0001);
      pkt.sport = 16'(32000 + c);
      pkt.dport = 16'd8443;
      conns[c] = new(pkt, (c >= CONNS - 2) ? 32'hFFFF_FF9B : 32'h0100_0000 * 32'(c + 1),
                     32'h6600_0000 + 32'(c));
      streams[c] = ref_filler(STALE_BYTES);
      foreach (automaton.patterns[3][i]) streams[c][100+i] = automaton.patterns[3][i];
      put(conns[c].syn());
      put(conns[c].syn_ack());
      put(conns[c].ack());
      put(client_data(c, 0, STALE_BYTES));
      h.wait_cycles(200);
    end

    // UDP flows that idle past their timeout, so the wheel re-arms each
    // several times before the expiry
    for (int f = 0; f < UDP_FLOWS; f++) begin
      hd_ref_pkt pkt = new();
      pkt.src = 128'(32'h0A72_0000 + f);
      pkt.dst = 128'(32'h0A73_0001);
      pkt.sport = 16'(6000 + f);
      pkt.dport = 16'd53;
      pkt.payload = ref_filler(40);
      put(pkt.build());
    end
    wait_rx();

    // Past the latest release time and the UDP deadlines, resends of the
    // released bytes leave stripped
    foreach (h.rx_frames[i]) due = h.rx_frames[i].ts;
    due += 1024 * UDP_UNITS + (16 * AGE_UNITS + 1) * TICK + model.retain.slack_ns + 1000;
    sb.note($sformatf("waiting until %0d ns", due));
    while (longint'(h.time_ns) < due) h.wait_cycles(500);
    foreach (conns[c]) put(client_data(c, 0, STALE_BYTES));
    settle(2000);

    ref_run_model();
    model.retain.finish(model, longint'(h.time_ns));
    model.age.finish(model, longint'($realtime));
    foreach (model.retain.open_text[i]) sb.error({"open release time: ", model.retain.open_text[i]});
    foreach (model.retain.errors[i]) sb.error({"model: ", model.retain.errors[i]});
    foreach (model.age.open_text[i]) sb.error({"outcome open: ", model.age.open_text[i]});
    ref_compare();
    check_retain_counters();
    model.age.check_times(sb, model);
    check_stripped();
    if (model.retain.counters[INDEX_RETAIN_RELEASES-INDEX_RETAIN_WINDOW_DROPS] != CONNS) begin
      sb.error($sformatf("model: %0d releases, the stimulus has %0d",
                         model.retain.counters[INDEX_RETAIN_RELEASES-INDEX_RETAIN_WINDOW_DROPS],
                         CONNS));
    end
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
