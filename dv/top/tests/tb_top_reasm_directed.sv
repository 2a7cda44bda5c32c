// =============================================================================
// tb_top_reasm_directed.sv: directed hold, overlap and release cases
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_reasm_directed;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(3_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_reasm_test.svh"

  localparam int DR15_FLOWS = 12;

  int flows = 0;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  // A connection after its handshake; every fourth is IPv6 and every third
  // starts its client stream 40 bytes below 2^32
  task automatic open_conn(output hd_ref_conn conn);
    hd_ref_pkt ends = new();
    int number = flows++;
    ends.ipv6 = (number % 4 == 0);
    ends.src = ends.ipv6 ? {96'h2001_0DB8_0000_0000_0000_00A0, 32'(number + 1)} :
        128'(32'h0AA0_0000 + number + 1);
    ends.dst = ends.ipv6 ? {96'h2001_0DB8_0000_0000_0000_00A1, 32'h1} : 128'(32'h0AA1_0001);
    ends.sport = 16'(30000 + number);
    ends.dport = 16'd8080;
    conn = new(
        ends,
        (number % 3 == 0) ? 32'hFFFF_FFD7 : 32'h0100_0000 * (number + 1),
        32'h7000_0000 + 32'(number)
    );
    put(conn.syn());
    put(conn.syn_ack());
    put(conn.ack());
  endtask

  // Client stream of length bytes with the literals at the given offsets
  function automatic bytes_t stream_with(int length, int at[$], int pattern[$]);
    bytes_t data = ref_filler(length);
    foreach (at[i]) begin
      bytes_t literal = automaton.patterns[pattern[i]];
      foreach (literal[k]) data[at[i]+k] = literal[k];
    end
    return data;
  endfunction

  function automatic bytes_t slice(bytes_t data, int first, int last);
    return data[first:last-1];
  endfunction

  task automatic send_at(hd_ref_conn conn, bytes_t data, int first, int last);
    put(conn.data_at(0, slice(data, first, last), first));
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  // A segment that fills a hole and overlaps both neighbours: the bytes
  // below the scan point and a held frame, then two held runs
  task automatic fill_between();
    hd_ref_conn conn;
    bytes_t data = stream_with(260, '{140}, '{0});
    open_conn(conn);
    send_at(conn, data, 0, 100);
    send_at(conn, data, 150, 250);
    send_at(conn, data, 80, 170);
    send_at(conn, data, 250, 260);

    open_conn(conn);
    data = stream_with(420, '{195, 345}, '{0, 1});
    send_at(conn, data, 100, 200);
    send_at(conn, data, 300, 400);
    send_at(conn, data, 150, 350);
    send_at(conn, data, 0, 100);
    send_at(conn, data, 400, 420);
  endtask

  // The same fill with one byte changed inside the held frame: the fill is
  // dropped with a conflict alert, and the true fill follows
  task automatic fill_conflict();
    hd_ref_conn conn;
    bytes_t data = stream_with(260, '{140}, '{0});
    bytes_t changed;
    open_conn(conn);
    send_at(conn, data, 0, 100);
    send_at(conn, data, 150, 250);
    changed = slice(data, 80, 170);
    changed[85] ^= 8'h01;
    put(conn.data_at(0, changed, 80));
    send_at(conn, data, 100, 150);
    send_at(conn, data, 250, 260);
  endtask

  // DR-15: held frames at 100, 200 and 300, then one segment over 0 to 399
  // with a literal across the first held frame's start. Every flow holds
  // its frames before the first fill, so the read-backs run at once. A
  // changed_frame of 0 to 2 changes one byte of a first fill inside that
  // held frame.
  task automatic over_three(int changed_frame[$]);
    hd_ref_conn conns[$];
    bytes_t streams[$];
    foreach (changed_frame[f]) begin
      hd_ref_conn conn;
      bytes_t data = stream_with(420, '{96}, '{2});
      open_conn(conn);
      conns.push_back(conn);
      streams.push_back(data);
    end
    foreach (conns[f]) begin
      for (int start = 100; start < 400; start += 100) begin
        send_at(conns[f], streams[f], start, start + 100);
      end
    end
    foreach (conns[f]) begin
      if (changed_frame[f] >= 0) begin
        bytes_t changed = slice(streams[f], 0, 400);
        changed[100*changed_frame[f]+150] ^= 8'h01;
        put(conns[f].data_at(0, changed, 0));
      end
      send_at(conns[f], streams[f], 0, 400);
      send_at(conns[f], streams[f], 400, 420);
    end
  endtask

  // Nine holes: the ninth hold is refused (HOLES); one segment then covers
  // every held frame, and the refused range comes again
  task automatic nine_holes();
    hd_ref_conn conn;
    bytes_t data = stream_with(1900, '{1795}, '{0});
    open_conn(conn);
    for (int hole = 0; hole < 9; hole++) send_at(conn, data, 200 * hole + 100, 200 * hole + 200);
    send_at(conn, data, 0, 1700);
    send_at(conn, data, 1700, 1900);
  endtask

  // A run of three frames and a segment that starts inside it, held and
  // compared at read-back, then the fill
  task automatic inside_run();
    hd_ref_conn conn;
    bytes_t data = stream_with(400, '{240}, '{1});
    open_conn(conn);
    for (int start = 100; start < 400; start += 100) send_at(conn, data, start, start + 100);
    send_at(conn, data, 150, 250);
    send_at(conn, data, 0, 100);
  endtask

  // A teardown of a holding flow: held runs in both directions, then an RST
  // at the client's scan point releases them with one eviction event
  task automatic teardown_holding();
    hd_ref_conn conn;
    bytes_t data = stream_with(500, '{110, 430}, '{0, 1});
    bytes_t reply = ref_filler(200);
    open_conn(conn);
    send_at(conn, data, 0, 50);
    send_at(conn, data, 100, 200);
    send_at(conn, data, 400, 500);
    put(conn.data_at(1, slice(reply, 50, 150), 50));
    put(conn.segment(0, 8'h04, '{}, conn.client_isn + 1 + 50, 0));
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  task automatic run();
    string lines[$];
    bit benign[bit [31:0]];
    int unchanged[$];
    h.reset_dut();
    h.tx_ready_pct = 80;
    ref_start(10);

    repeat (DR15_FLOWS) unchanged.push_back(-1);
    fill_between();
    fill_conflict();
    over_three(unchanged);
    over_three('{0, 1, 2});
    nine_holes();
    inside_run();
    teardown_holding();
    wait_rx();
    sb.note($sformatf("traffic taken by cycle %0d", h.cycles));

    // Every frame here is short, so STATUS.DRAINED and an empty frame store
    // show the end of the work, and a short quiet window is enough
    settle(1500);
    sb.note($sformatf("settled at cycle %0d", h.cycles));
    reasm_check(lines);

    // Streams without a skip or an alert are compared with tshark's, which
    // keeps the later copy of differing bytes where the block keeps the first
    foreach (model.flow_order[i]) begin
      hd_ref_flow flow = model.flows[model.flow_order[i]];
      if (!flow.closed) benign[flow.desc.flow_id] = 1'b1;
    end
    foreach (model.events[e]) benign.delete(model.events[e].hdr.flow_id);
    check_capture(benign);
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
