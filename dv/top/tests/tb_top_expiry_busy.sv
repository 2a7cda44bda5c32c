// =============================================================================
// tb_top_expiry_busy.sv: expiry tasks queued behind busy lanes
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_expiry_busy;
  `HD_TOP_HARNESS(#(
      .MAX_CYCLES(1_000_000)
  ))

  `include "dv/top/tests/hd_ref_test.svh"

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  localparam int unsigned TICK = 300;
  localparam int unsigned IDLE_UNITS = 3;
  localparam longint unsigned IDLE_NS = 1024 * IDLE_UNITS;
  localparam int unsigned LONG_UNITS = 4000;
  localparam real CYCLE_NS = 2.353;

  localparam int CONNS = 8;
  localparam int ROUNDS = 28;
  localparam int ROUND_NS = 1500;
  localparam int JUMBOS = 48;
  localparam int JUMBO_START_NS = 2000;
  localparam int JUMBO_GAP_NS = 350;
  localparam int JUMBO_PAYLOAD = 8958;

  hd_ref_conn conns[CONNS];

  function automatic int ns_cycles(longint unsigned ns);
    return int'(real'(ns) / CYCLE_NS);
  endfunction

  function automatic hd_ref_conn connection(int number);
    hd_ref_pkt pkt = new();
    pkt.src = 128'(32'h0A70_0000 + number);
    pkt.dst = 128'(32'h0A71_0001);
    pkt.sport = 16'(36000 + number);
    pkt.dport = 16'd443;
    connection = new(pkt, 32'h3000_0000 + 32'(number) * 32'h0010_0000, 32'h7000_0000 + 32'(number));
  endfunction

  function automatic bytes_t jumbo(int number);
    hd_ref_pkt pkt = new();
    pkt.src = 128'(32'h0A72_0000 + number);
    pkt.dst = 128'(32'h0A73_0001);
    pkt.sport = 16'(37000 + number);
    pkt.dport = 16'd9000;
    pkt.payload = ref_filler(JUMBO_PAYLOAD);
    return pkt.build();
  endfunction

  // 30 to 60 bytes, every third segment with a pattern of no action in it,
  // so the flows' frames all leave
  function automatic bytes_t segment_payload(int round, int number);
    bytes_t data = ref_filler($urandom_range(30, 60));
    int quiet[$];
    foreach (automaton.patterns[k]) begin
      if (automaton.actions[k] == 0 && automaton.patterns[k].size() <= 16) quiet.push_back(k);
    end
    if ((round + number) % 3 == 0) begin
      bytes_t literal = automaton.patterns[quiet[(round+number)%quiet.size()]];
      foreach (literal[i]) data[10+i] = literal[i];
    end
    return data;
  endfunction

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  task automatic run();
    bit [31:0] conn_ids[CONNS];
    longint unsigned last_ts[bit [31:0]];
    longint unsigned ends_at[bit [31:0]][$];
    longint unsigned largest_gap = 0;
    longint unsigned stop_ns;

    h.reset_dut();
    ref_start(10);
    h.csr_write(CSR_TIMEOUT_EST, IDLE_UNITS);
    h.csr_write(CSR_TIMEOUT_CLOSING, LONG_UNITS);
    h.csr_write(CSR_TIMEOUT_CLOSED, LONG_UNITS);
    h.csr_write(CSR_TIMEOUT_UDP, IDLE_UNITS);
    h.csr_write(CSR_TICK_NS, TICK);
    model.age = new(TICK);
    model.age.timeout_est = IDLE_UNITS;
    model.age.timeout_closing = LONG_UNITS;
    model.age.timeout_closed = LONG_UNITS;
    model.age.timeout_udp = IDLE_UNITS;

    // Handshakes, and a segment of each connection every 1.5 us from then on
    foreach (conns[c]) begin
      conns[c] = connection(c);
      conn_ids[c] = ref_parse(conns[c].syn(), cfg).flow_id;
      put(conns[c].syn());
      put(conns[c].syn_ack());
      put(conns[c].ack());
    end
    fork
      for (int round = 0; round < ROUNDS; round++) begin
        h.wait_cycles(ns_cycles(ROUND_NS));
        foreach (conns[c]) put(conns[c].data(0, segment_payload(round, c)));
      end
      begin
        h.wait_cycles(ns_cycles(JUMBO_START_NS));
        for (int n = 0; n < JUMBOS; n++) begin
          put(jumbo(n));
          h.wait_cycles(ns_cycles(JUMBO_GAP_NS));
        end
      end
    join
    wait_rx();
    stop_ns = longint'(h.time_ns);

    // Every connection idle past its deadline, plus a tick and the slack
    h.wait_cycles(ns_cycles(IDLE_NS + 2 * TICK + model.age.slack_ns + 1000));
    settle(2000, 400_000);

    // The connections' frames must come close enough for a single outcome
    foreach (h.rx_frames[i]) begin
      hd_ref_desc desc = ref_parse(h.rx_frames[i].data, cfg);
      if (desc.err != ERR_NONE || !desc.is_tcp) continue;
      if (last_ts.exists(desc.flow_id) && desc.payload_len > 0) begin
        longint unsigned gap = h.rx_frames[i].ts - last_ts[desc.flow_id];
        if (gap > largest_gap) largest_gap = gap;
      end
      last_ts[desc.flow_id] = h.rx_frames[i].ts;
    end
    sb.note($sformatf("largest gap between segments of a connection %0d ns, traffic ended at %0d ns",
                      largest_gap, stop_ns));

    drain_rings();

    // One expiry record per connection, none before its last segment's
    // deadline
    foreach (sb.got_events[e]) begin
      if (sb.got_events[e].hdr.kind != EVENT_FLOW_END) continue;
      ends_at[sb.got_events[e].hdr.flow_id].push_back(longint'(sb.got_events[e].hdr.time_ns));
    end
    foreach (conn_ids[c]) begin
      bit [31:0] id = conn_ids[c];
      if (!ends_at.exists(id) || ends_at[id].size() != 1) begin
        sb.error($sformatf("connection %0d (%08x): %0d flow-end records, expected 1", c, id,
                           ends_at.exists(id) ? ends_at[id].size() : 0));
        continue;
      end
      if (ends_at[id][0] < last_ts[id] + IDLE_NS) begin
        sb.error($sformatf("connection %0d (%08x): expired at %0d ns, last segment at %0d ns",
                           c, id, ends_at[id][0], last_ts[id]));
      end
    end

    ref_run_model();
    model.age.finish(model, longint'(h.time_ns));
    foreach (model.age.open_text[i]) sb.error({"outcome open: ", model.age.open_text[i]});
    ref_compare();
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
