// =============================================================================
// tb_top_syn_payload.sv: a SYN flood whose SYNs carry one byte each
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_syn_payload;
  `HD_TOP_HARNESS(#(
      .MAX_CYCLES(4_000_000)
  ))

  `include "dv/top/tests/hd_ref_test.svh"
  import hd_ref_table_pkg::*;

  // Twelve SYNs into each of 256 half-open sets are three turnovers of
  // their four ways. A SYN padded to 80 bytes takes 104 bytes of wire time
  // with its overhead, so the flood comes at 120 Mpps. The limiter passes a
  // burst of 16 alerts and then one a microsecond, and the flood must be
  // taken without an ingress stall.
  localparam int SETS = 256;
  localparam int SYNS_PER_SET = 12;
  localparam int ALERTS_PER_MS = 1000;
  localparam int ALERT_BURST = 16;
  localparam int SYN_FRAME_BYTES = 80;
  localparam real FLOOD_MPPS = 120.0;
  localparam real CLOCK_NS = 2.353;

  hd_ref_set_aim aim;
  bit            flood_flow[bit [31:0]];
  longint        region_writes[4];
  bit            watching = 1'b0;
  int            flood_written;

  // HBM write bursts by region: table, segment, timer and retained store
  always @(posedge h.clk) begin
    if (watching && h.m_axi_hbm_awvalid && h.m_axi_hbm_awready) begin
      bit [39:0] addr = h.m_axi_hbm_awaddr;
      if (addr >= RETAIN_BASE) region_writes[3]++;
      else if (addr >= TIMER_BASE) region_writes[2]++;
      else if (addr >= SEGMENT_BASE) region_writes[1]++;
      else region_writes[0]++;
    end
  end

  function automatic bytes_t flood_syn(int set);
    hd_ref_pkt pkt = new();
    int port = -1;
    bit [31:0] src;
    bit [31:0] dst;
    while (port < 0) begin
      src  = 32'h0C00_0000 + 32'($urandom_range(0, 32'h9EFF_FFFF));
      dst  = {16'hAC10, 16'($urandom)};
      port = aim.port(src, dst, 16'd443, 8'd6, set);
    end
    pkt.src     = 128'(src);
    pkt.dst     = 128'(dst);
    pkt.sport   = 16'(port);
    pkt.dport   = 16'd443;
    pkt.proto   = 8'd6;
    pkt.flags   = 8'h02;
    pkt.seq     = $urandom;
    pkt.payload = '{8'($urandom)};
    pkt.min_len = SYN_FRAME_BYTES;
    return pkt.build();
  endfunction

  // The limiter decides which SYN-data alerts of the flood are written, so
  // those are checked apart: each written one must be one that the model
  // raised, and their number must fit the rate
  task automatic check_flood_alerts(longint elapsed_ns);
    int want[string];
    int written = 0;
    int bound = ALERT_BURST + int'((ALERTS_PER_MS * elapsed_ns + 999_999) / 1_000_000);
    hd_event_t kept_model[$];
    hd_event_t kept_got[$];
    foreach (model.events[i]) begin
      hd_event_t value = model.events[i];
      if (value.hdr.kind == EVENT_ALERT && value.hdr.reason == ALERT_SYN_DATA &&
          flood_flow.exists(value.hdr.flow_id)) begin
        value.hdr.count = '0;
        want[hd_ref_scoreboard::event_text(value)]++;
      end else begin
        kept_model.push_back(model.events[i]);
      end
    end
    foreach (sb.got_events[i]) begin
      hd_event_t value = sb.got_events[i];
      if (value.hdr.kind == EVENT_ALERT && value.hdr.reason == ALERT_SYN_DATA &&
          flood_flow.exists(value.hdr.flow_id)) begin
        string text;
        value.hdr.count = '0;
        text = hd_ref_scoreboard::event_text(value);
        written++;
        if (!want.exists(text) || want[text] == 0) sb.error({"SYN-data alert not raised: ", text});
        else want[text]--;
      end else begin
        kept_got.push_back(sb.got_events[i]);
      end
    end
    model.events = kept_model;
    sb.got_events = kept_got;
    sb.note($sformatf("%0d SYN-data alerts of the flood written, at most %0d", written, bound));
    if (written == 0 || written > bound) begin
      sb.error($sformatf("%0d SYN-data alerts written, 1 to %0d expected", written, bound));
    end
    flood_written = written;
  endtask

  task automatic run();
    hd_ref_conn conn;
    longint first_ns;
    longint last_ns;
    longint stalls;
    int order[$];
    int syns = 0;

    h.reset_dut();
    ref_start(10);
    h.csr_write(CSR_ALERT_RATE, ALERTS_PER_MS);
    aim = new();

    // Flood at line rate, each round over the sets in a new order
    for (int set = 0; set < SETS; set++) order.push_back(1000 + 29 * set);
    watching = 1'b1;
    h.rx_line_rate = 1'b1;
    for (int round = 0; round < SYNS_PER_SET; round++) begin
      order.shuffle();
      foreach (order[i]) begin
        bytes_t frame = flood_syn(order[i]);
        flood_flow[ref_parse(frame, cfg).flow_id] = 1'b1;
        put(frame);
        syns++;
      end
    end
    wait_rx(400_000);
    h.rx_line_rate = 1'b0;
    stalls = h.rx_stall_cycles;
    first_ns = longint'(h.rx_frames[0].ts);
    last_ns = longint'(h.rx_frames[$].ts);

    // The flood's own writes are counted up to here, because the connection
    // below is retained as usual
    settle(1000);
    watching = 1'b0;

    // A connection after the flood is tracked and scanned as usual
    begin
      hd_ref_pkt pkt = new();
      pkt.src = 128'(32'h0B70_0001);
      pkt.dst = 128'(32'hAC20_0001);
      pkt.sport = 16'd41000;
      pkt.dport = 16'd443;
      conn = new(pkt, 32'h0200_0000, 32'h0300_0000);
      put(conn.syn());
      put(conn.syn_ack());
      put(conn.ack());
      put(conn.data(0, {ref_filler(9), automaton.patterns[0]}));
      put(conn.data(1, {ref_filler(5), automaton.patterns[1]}));
    end
    settle(1000);

    ref_run_model();
    drain_rings();
    check_flood_alerts(longint'(h.time_ns) - first_ns);
    sb.check_egress(model, h.tx_frames);
    sb.check_hits(model);
    sb.check_events(model);
    read_counters();
    sb.check_counters(model, counters);
    check_table();
    $display("%s: %0d SYNs of one byte at %0.1f Mpps, stall cycles %0d, HBM write bursts: table %0d, segment %0d, timer %0d, retained %0d",
             h.test, syns, 1.0e3 * real'(syns) / real'(last_ns - first_ns), stalls,
             region_writes[0], region_writes[1], region_writes[2], region_writes[3]);
    $display("%s: SYN_DATA %0d, ALERTS %0d, ALERTS_DROPPED %0d, EVICTIONS %0d, RETAIN_RELEASES %0d",
             h.test, counters[INDEX_SYN_DATA], counters[CNT_ALERTS], counters[CNT_ALERTS_DROPPED],
             counters[CNT_EVICTIONS], counters[INDEX_RETAIN_RELEASES]);
    if (stalls != 0) sb.error($sformatf("ingress stalled %0d cycles in the flood", stalls));
    if (1.0e3 * real'(syns) / real'(last_ns - first_ns) < 0.99 * FLOOD_MPPS) begin
      sb.error($sformatf("the flood was taken at %0.1f Mpps, offered at %0.1f Mpps",
                         1.0e3 * real'(syns) / real'(last_ns - first_ns), FLOOD_MPPS));
    end
    if (region_writes[1] != 0 || region_writes[3] != 0) begin
      sb.error("the flood wrote the segment region or the retained store");
    end
    for (int n = INDEX_RETAIN_WINDOW_DROPS; n <= INDEX_RETAIN_SLIDES; n++) begin
      if (counters[n] != 0) sb.error($sformatf("retained-copy counter %0d is %0d", n, counters[n]));
    end
    begin
      longint written = longint'(flood_written);
      foreach (sb.got_events[i]) if (sb.got_events[i].hdr.kind == EVENT_ALERT) written++;
      if (counters[CNT_ALERTS_DROPPED] != counters[CNT_ALERTS] - written) begin
        sb.error($sformatf("ALERTS_DROPPED %0d, but %0d of %0d alerts were written",
                           counters[CNT_ALERTS_DROPPED], written, counters[CNT_ALERTS]));
      end
    end
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
