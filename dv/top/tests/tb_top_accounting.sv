// =============================================================================
// tb_top_accounting.sv: flow-end records of teardown and idle expiry
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_accounting;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(3_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"

  // ---------------------------------------------------------------------------
  // Wheel settings
  // ---------------------------------------------------------------------------

  // The wheel turns once in 65,536 ns. The established timeout is longer
  // than 4,095 ticks, so those flows are placed again before they expire,
  // after the wrap. TIMEOUT_CLOSED belongs to no state that a record in HBM
  // can hold here, and is one unit so that a flow given it by mistake shows.
  localparam int unsigned TICK = 16;
  localparam int unsigned EST_UNITS = 70;
  localparam int unsigned CLOSING_UNITS = 5;
  localparam int unsigned CLOSED_UNITS = 1;
  localparam int unsigned UDP_UNITS = 8;
  localparam longint unsigned EST_NS = 1024 * EST_UNITS;

  longint unsigned start_ns;
  int flow_number = 0;

  // Waits until t ns after the wheel was started
  task automatic wait_until(longint unsigned t);
    while (longint'($realtime) < start_ns + t) h.wait_cycles(20);
  endtask

  function automatic hd_ref_pkt endpoints(bit ipv6);
    hd_ref_pkt pkt = new();
    flow_number++;
    pkt.ipv6 = ipv6;
    pkt.src = ipv6 ? {96'h2001_0DB8_0005_0000_0000_0000, 32'(flow_number)} :
        128'(32'h0A05_0000 + flow_number);
    pkt.dst = ipv6 ? {96'h2001_0DB8_0005_0001_0000_0000, 32'(flow_number)} :
        128'(32'h0A15_0000 + flow_number);
    pkt.sport = 16'(30000 + flow_number);
    pkt.dport = 16'(flow_number % 3 == 0 ? 443 : 80);
    return pkt;
  endfunction

  function automatic hd_ref_conn open_conn(bit ipv6);
    hd_ref_conn conn = new(endpoints(ipv6), $urandom, $urandom);
    return conn;
  endfunction

  task automatic handshake(hd_ref_conn conn);
    put(conn.syn());
    put(conn.syn_ack());
    put(conn.ack());
  endtask

  task automatic udp_frame(hd_ref_pkt flow, bit reverse, int length, int pattern = -1);
    hd_ref_pkt pkt = reverse ? flow.reply() : flow.clone();
    pkt.payload = ref_filler(length);
    if (pattern >= 0) pkt.payload = {pkt.payload, automaton.patterns[pattern]};
    put(pkt.build());
  endtask

  // ---------------------------------------------------------------------------
  // Checks of the records left in HBM
  // ---------------------------------------------------------------------------

  // Every valid record in the table must hold a valid timer field
  task automatic check_timer_fields();
    int checked = 0;
    for (int slot = 0; slot < 2 << 10; slot++) begin
      bit [511:0] key_line;
      h.hbm_read_line(40'(slot_addr(slot)), key_line);
      if (!key_line[8*KEY_VALID]) continue;
      checked++;
      if (!key_line[15]) begin
        sb.error($sformatf("slot %0d (flow %08x): timer field %04x not valid", slot,
                           key_line[8*KEY_FLOW_ID+:32], key_line[15:0]));
      end
    end
    sb.note($sformatf("%0d timer fields checked", checked));
    if (checked == 0) sb.error("no record left in the table to check its timer field");
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  task automatic run();
    hd_ref_conn established[6];
    hd_ref_conn half_closed[4];
    hd_ref_conn closing[3];
    hd_ref_conn finished[2];
    hd_ref_conn reset[2];
    hd_ref_conn stray_reset[2];
    hd_ref_conn reopened;
    hd_ref_pkt udp[8];
    hd_ref_pkt kept[3];
    hd_ref_pkt late[4];
    hd_ref_conn lasting;
    longint unsigned end_ns;
    int opening_last_id;

    h.reset_dut();
    ref_start(10);
    h.csr_write(CSR_TIMEOUT_EST, EST_UNITS);
    h.csr_write(CSR_TIMEOUT_CLOSING, CLOSING_UNITS);
    h.csr_write(CSR_TIMEOUT_CLOSED, CLOSED_UNITS);
    h.csr_write(CSR_TIMEOUT_UDP, UDP_UNITS);
    h.csr_write(CSR_TICK_NS, TICK);
    start_ns = longint'($realtime);
    model.age = new(TICK);
    model.age.timeout_est = EST_UNITS;
    model.age.timeout_closing = CLOSING_UNITS;
    model.age.timeout_closed = CLOSED_UNITS;
    model.age.timeout_udp = UDP_UNITS;

    // Opening: established connections with data both ways,
    // half-closed ones (one FIN), closing ones (both FINs, last ACK missing),
    // teardowns by FIN and RST, and RSTs away from the scan point
    foreach (established[c]) begin
      established[c] = open_conn(c % 2);
      handshake(established[c]);
      put(established[c].data(0, {ref_filler(30 + 7 * c), automaton.patterns[c%2]}));
      put(established[c].data(1, ref_filler(200 + c)));
    end
    foreach (half_closed[c]) begin
      half_closed[c] = open_conn(c % 2);
      handshake(half_closed[c]);
      put(half_closed[c].data(0, ref_filler(100 + c)));
      put(half_closed[c].data(1, ref_filler(50)));
      put(half_closed[c].fin(c % 2));
      if (c < 2) put(half_closed[c].ack(!(c % 2)));
    end
    foreach (closing[c]) begin
      closing[c] = open_conn(c % 2);
      handshake(closing[c]);
      put(closing[c].data(0, ref_filler(64)));
      put(closing[c].fin(0));
      put(closing[c].fin(1));
    end
    foreach (finished[c]) begin
      finished[c] = open_conn(c % 2);
      handshake(finished[c]);
      put(finished[c].data(0, ref_filler(80)));
      put(finished[c].data(1, ref_filler(90)));
      put(finished[c].fin(0));
      put(finished[c].fin(1));
      put(finished[c].ack(0));
    end
    foreach (reset[c]) begin
      reset[c] = open_conn(c % 2);
      handshake(reset[c]);
      put(reset[c].data(1, ref_filler(70)));
      put(reset[c].rst(c % 2));
    end
    foreach (stray_reset[c]) begin
      bytes_t frame;
      stray_reset[c] = open_conn(c % 2);
      handshake(stray_reset[c]);
      put(stray_reset[c].data(0, ref_filler(120)));
      stray_reset[c].client_seq += 32'd5000;
      frame = stray_reset[c].rst(0);
      stray_reset[c].client_seq -= 32'd5000;
      put(frame);
    end

    opening_last_id = next_id;

    // UDP flows of two frames, four of them back to back so that their
    // entries share a tick
    foreach (udp[f]) begin
      udp[f] = endpoints(f % 3 == 0);
      udp_frame(udp[f], 0, 40 + f, (f == 2) ? 2 : -1);
      if (f >= 4) wait_until(longint'(f) * 1500);
      udp_frame(udp[f], 1, 20 + f);
    end

    // UDP flows kept alive every 5 us up to 42 us
    foreach (kept[f]) kept[f] = endpoints(f == 1);
    for (int round = 0; round * 5000 <= 30_000; round++) begin
      wait_until(longint'(round) * 5000 + 12_000);
      foreach (kept[f]) udp_frame(kept[f], round % 2, 30 + round);
    end

    // After the half-closed and UDP flows expired: a segment of an expired
    // connection is untracked, two expired UDP flows start again, and one
    // expired connection opens again and ends by FIN
    wait_until(30_000);
    put(half_closed[0].data(0, ref_filler(40)));
    put(half_closed[3].ack(0));
    udp_frame(udp[0], 0, 33);
    udp_frame(udp[5], 1, 44, 0);
    reopened = new(half_closed[1].client, $urandom, $urandom);
    handshake(reopened);
    put(reopened.data(0, ref_filler(60)));
    put(reopened.fin(0));
    put(reopened.fin(1));
    put(reopened.ack(0));

    // UDP flows whose deadlines fall before and across the wrap at
    // 65,536 ns, and a connection still in HBM at the end
    foreach (late[f]) late[f] = endpoints(f % 2);
    wait_until(52_000);
    udp_frame(late[0], 0, 50);
    udp_frame(late[1], 1, 60, 4);
    wait_until(60_000);
    udp_frame(late[2], 0, 70);
    wait_until(66_000);
    udp_frame(late[3], 0, 80);
    udp_frame(late[0], 1, 90);
    wait_until(70_000);
    lasting = open_conn(1'b0);
    handshake(lasting);
    put(lasting.data(1, ref_filler(33)));

    // The established flows of the opening expire EST_NS after their last
    // frame
    wait_rx();
    end_ns = 0;
    foreach (h.rx_frames[i]) begin
      longint at = longint'(h.rx_frames[i].ts) - longint'(start_ns);
      if (h.rx_frames[i].id < opening_last_id && at > longint'(end_ns)) end_ns = at;
    end
    end_ns += EST_NS + 6000;
    sb.note($sformatf("opening ends at %0d ns, the run at %0d ns", end_ns - EST_NS - 6000,
                      end_ns));
    wait_until(end_ns);

    // Timer fields while the connection opened last is still in HBM; the
    // wheel's own traffic can keep the ports busy for tens of us in settle
    check_timer_fields();
    settle(3000);

    ref_run_model();
    model.age.finish(model, longint'($realtime));
    foreach (model.age.open_text[i]) sb.error({"outcome open: ", model.age.open_text[i]});
    ref_compare();
    model.age.check_times(sb, model);
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
