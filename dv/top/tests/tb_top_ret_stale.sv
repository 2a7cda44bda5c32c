// =============================================================================
// tb_top_ret_stale.sv: never-acknowledged spans beside benign bulk flows
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_ret_stale;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(4_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_ret_test.svh"

  // The smallest store, 255 usable pages. Each stale connection holds one
  // page that its receiver never acknowledges, and each benign flow up to
  // two, so the store runs out in the third phase.
  localparam int PAGES = 256;
  localparam int STALE = 246;
  localparam int LATE_STALE = 7;
  localparam int BENIGN = 4;
  localparam int STALE_BYTES = 300;
  localparam int MSS = 1000;
  localparam int BENIGN_SEGMENTS = 8;

  // Release after 10 x 16 ticks of 512 ns without an acknowledgement, after
  // the last phase, and no idle expiry within the run. The earliest release
  // of a first-phase span comes about 20 us after the late phase ends.
  localparam int unsigned TICK = 512;
  localparam int unsigned AGE_UNITS = 10;
  localparam int unsigned EST_UNITS = 4000;

  hd_ref_conn stale      [STALE+LATE_STALE];
  hd_ref_conn benign     [          BENIGN];
  bytes_t     stale_data [STALE+LATE_STALE];
  bytes_t     benign_data[          BENIGN];

  // Offset 0 of every connection starts a page, so each stale segment
  // touches exactly one
  function automatic hd_ref_conn connection(int number, bit ipv6);
    hd_ref_pkt  pkt = new();
    hd_ref_conn conn;
    pkt.ipv6 = ipv6;
    if (ipv6) begin
      pkt.src = {96'h2001_0DB8_0000_0000_0000_0009, 32'(number)};
      pkt.dst = {96'h2001_0DB8_0000_0000_0000_000A, 32'(number)};
    end else begin
      pkt.src = 128'(32'h0A90_0000 + number);
      pkt.dst = 128'(32'h0A91_0000 + number);
    end
    pkt.sport = 16'(20000 + number);
    pkt.dport = 16'd8080;
    conn = new(pkt, 32'(number) * 32'h0010_0000 - 1, 32'h7700_0000 + 32'(number));
    return conn;
  endfunction

  function automatic bytes_t client_data(hd_ref_conn conn, bytes_t data, int first, int count);
    bytes_t payload;
    for (int i = 0; i < count; i++) payload.push_back(data[first+i]);
    return conn.segment(0, 8'h18, payload, conn.client_isn + 1 + 32'(first), conn.server_isn + 1);
  endfunction

  function automatic bytes_t server_ack(hd_ref_conn conn, int offset);
    return conn.segment(1, 8'h10, '{}, conn.server_isn + 1, conn.client_isn + 1 + 32'(offset));
  endfunction

  task automatic handshake(hd_ref_conn conn);
    put(conn.syn());
    put(conn.syn_ack());
    put(conn.ack());
  endtask

  // Segment s of every benign flow in round s, each acknowledged two rounds
  // later, with every third one resent before its acknowledgement. The
  // rounds are spaced so that no cell reaches its reference cap.
  task automatic benign_bulk();
    for (int s = 0; s < BENIGN_SEGMENTS; s++) begin
      foreach (benign[f]) begin
        put(client_data(benign[f], benign_data[f], s * MSS, MSS));
        if (s % 3 == 2) put(client_data(benign[f], benign_data[f], (s - 1) * MSS, MSS));
        if (s >= 2) put(server_ack(benign[f], (s - 1) * MSS));
      end
      h.wait_cycles(600);
    end
  endtask

  // Release records per flow ID, counted from the event ring
  function automatic int releases_of(hd_ref_conn conn);
    bit [31:0] flow_id = ref_parse(conn.ack(), cfg).flow_id;
    int found = 0;
    foreach (sb.got_events[i]) begin
      if (sb.got_events[i].hdr.kind == hd_event_type_e'(EVENT_RELEASE) &&
          sb.got_events[i].hdr.flow_id == flow_id) begin
        found++;
      end
    end
    return found;
  endfunction

  task automatic run();
    longint unsigned due = 0;
    int wrong = 0;
    h.reset_dut();
    retain_setup(RETAIN_WINDOW_MAX, PAGES, AGE_UNITS);
    ref_start(11);
    h.csr_write(CSR_TIMEOUT_EST, EST_UNITS);
    h.csr_write(CSR_TIMEOUT_CLOSING, EST_UNITS);
    h.csr_write(CSR_TIMEOUT_CLOSED, EST_UNITS);
    h.csr_write(CSR_TIMEOUT_UDP, EST_UNITS);
    h.csr_write(CSR_TICK_NS, TICK);
    model.age = new(TICK);
    model.age.timeout_est = EST_UNITS;
    model.age.timeout_closing = EST_UNITS;
    model.age.timeout_closed = EST_UNITS;
    model.age.timeout_udp = EST_UNITS;
    model.retain = retain_model(RETAIN_WINDOW_MAX, PAGES, AGE_UNITS, TICK);

    foreach (stale[c]) begin
      stale[c] = connection(c + 1, c % 4 == 0);
      stale_data[c] = ref_filler(STALE_BYTES);
    end
    foreach (benign[f]) begin
      benign[f] = connection(1000 + f, f % 2 == 1);
      benign_data[f] = ref_filler(BENIGN_SEGMENTS * MSS);
      handshake(benign[f]);
    end

    // Phase 1: one unacknowledged segment on each stale connection
    for (int c = 0; c < STALE; c++) begin
      handshake(stale[c]);
      put(client_data(stale[c], stale_data[c], 0, STALE_BYTES));
    end
    wait_rx();

    // Phase 2: benign bulk flows with resends, acknowledged two segments
    // behind
    benign_bulk();

    // The store decides requests in the order they reach it, and a benign
    // flow's acknowledgements wait behind its own scans for several
    // microseconds. Every phase 2 frame must leave the block before the
    // late appends, or the pages those acknowledgements free are still
    // held when the first late connection asks for one.
    settle(1000);
    if (h.tx_frames.size() != h.rx_frames.size()) begin
      sb.error($sformatf("%0d of %0d frames left before the late phase", h.tx_frames.size(),
                         h.rx_frames.size()));
    end

    // Phase 3: the last stale connections find the store full. They go one
    // at a time, because two appends that race for the last page may be
    // taken in either order.
    for (int c = STALE; c < STALE + LATE_STALE; c++) begin
      handshake(stale[c]);
      put(client_data(stale[c], stale_data[c], 0, STALE_BYTES));
      h.wait_cycles(1500);
    end

    // A benign resend with the store full still finds its copy
    put(client_data(benign[0], benign_data[0], (BENIGN_SEGMENTS - 1) * MSS, MSS));
    foreach (benign[f]) put(server_ack(benign[f], BENIGN_SEGMENTS * MSS));
    wait_rx();

    // Wait past the latest release time of every stale span, then resend
    // every 16th stale segment and the late ones. Released bytes leave
    // stripped, and the refused segments now find a page.
    foreach (h.rx_frames[i]) due = h.rx_frames[i].ts;
    due += (16 * AGE_UNITS + 1) * TICK + model.retain.slack_ns + 1000;
    sb.note($sformatf("waiting for releases until %0d ns", due));
    while (longint'(h.time_ns) < due) h.wait_cycles(500);
    foreach (stale[c]) begin
      if (c % 16 == 0 || c >= STALE) put(client_data(stale[c], stale_data[c], 0, STALE_BYTES));
    end

    settle(3000);
    ret_check();
    check_stripped();

    // Each stale span of the first phase is released once, and no benign
    // span is
    for (int c = 0; c < STALE; c++) if (releases_of(stale[c]) != 1) wrong++;
    foreach (benign[f]) if (releases_of(benign[f]) != 0) wrong++;
    if (wrong != 0) sb.error($sformatf("%0d connections with a wrong number of releases", wrong));
    sb.note($sformatf(
            "retained copy: peak %0d pages, %0d full drops, %0d stripped, %0d compared",
            model.retain.peak_pages,
            model.retain.counter(
                INDEX_RETAIN_FULL_DROPS
            ),
            model.retain.counter(
                INDEX_STRIPPED
            ),
            model.retain.compared
            ));
    if (model.retain.counter(INDEX_RETAIN_FULL_DROPS) == 0) begin
      sb.error("the store never ran out in the model, so the test shows nothing");
    end
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
