// =============================================================================
// tb_top_seg_order.sv: differing held frames compared past a drop
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_seg_order;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(1_500_000)))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_reasm_test.svh"

  // Genuine bytes carry pattern 3, forged ones pattern 2, whose mirror
  // action marks every later frame of a flow that scanned forged bytes
  localparam int GENUINE = 3;
  localparam int FORGED = 2;

  int flows = 0;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  task automatic open_conn(output hd_ref_conn conn);
    hd_ref_pkt ends = new();
    int number = flows++;
    ends.src = 128'(32'h0AE0_0000 + number);
    ends.dst = 128'(32'h0AE1_0001);
    ends.sport = 16'(41000 + number);
    ends.dport = 16'd443;
    conn = new(ends, 32'h0A00_0000 * (number + 1) + 32'd7, 32'h2600_0000 + 32'(number));
    put(conn.syn());
    put(conn.syn_ack());
    put(conn.ack());
  endtask

  function automatic bytes_t place(bytes_t data, int at, int pattern);
    bytes_t literal = automaton.patterns[pattern];
    foreach (literal[k]) data[at+k] = literal[k];
    return data;
  endfunction

  // Forged copy: the genuine stream with bytes [first, last) replaced
  function automatic bytes_t forge(bytes_t data, int first, int last);
    for (int x = first; x < last; x++) data[x] = data[x] ^ 8'h21;
    return data;
  endfunction

  task automatic send_at(hd_ref_conn conn, bytes_t data, int first, int last);
    put(conn.data_at(0, data[first:last-1], first));
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  // A [100, 200) first, then B [150, 250) differing from A, then C
  // [180, 300) equal to B and differing from A on [180, 200). B and C are
  // both later than A, so both are dropped: C must be compared with A once B
  // is gone, not with B. The forged literal at 260 lies only in C.
  task automatic behind_drop();
    hd_ref_conn conn;
    bytes_t data = place(ref_filler(400), 230, GENUINE);
    bytes_t forged = place(forge(data, 150, 300), 260, FORGED);
    open_conn(conn);
    send_at(conn, data, 100, 200);
    send_at(conn, forged, 150, 250);
    send_at(conn, forged, 180, 300);
    send_at(conn, data, 0, 100);
    send_at(conn, data, 200, 300);
    send_at(conn, data, 300, 400);
  endtask

  // B [150, 250) differs from A [100, 200) and arrived last, C [200, 300)
  // arrived between them and equals B on [200, 250). B must not reach the
  // lane before A, and A, C and D [300, 400) leave in order with the
  // literals across 200 and 300 found.
  task automatic drop_ahead();
    hd_ref_conn conn;
    bytes_t data = place(place(ref_filler(500), 197, GENUINE), 298, GENUINE);
    bytes_t forged = place(forge(data, 150, 200), 160, FORGED);
    open_conn(conn);
    send_at(conn, data, 100, 200);
    send_at(conn, data, 200, 300);
    send_at(conn, forged, 150, 250);
    send_at(conn, data, 300, 400);
    send_at(conn, data, 0, 100);
    send_at(conn, data, 400, 500);
  endtask

  // B [150, 250) arrived first, A [100, 200) later with other bytes on
  // [150, 200): A is dropped, and B is kept behind a skipped range
  task automatic later_below();
    hd_ref_conn conn;
    bytes_t data = place(ref_filler(400), 210, GENUINE);
    bytes_t forged = place(forge(data, 150, 200), 170, FORGED);
    open_conn(conn);
    send_at(conn, data, 150, 250);
    send_at(conn, forged, 100, 200);
    send_at(conn, data, 250, 350);
    send_at(conn, data, 0, 100);
    send_at(conn, data, 350, 400);
  endtask

  // A [100, 300) first, B [150, 250) an exact copy, C [260, 400) differing
  // from A on [260, 300) and arrived last: C overlaps A beyond its neighbour
  // B and must be compared with A's bytes too, so it is dropped
  task automatic past_neighbour();
    hd_ref_conn conn;
    bytes_t data = place(ref_filler(500), 330, GENUINE);
    bytes_t forged = place(forge(data, 260, 300), 270, FORGED);
    open_conn(conn);
    send_at(conn, data, 100, 300);
    send_at(conn, data, 150, 250);
    send_at(conn, forged, 260, 400);
    send_at(conn, data, 0, 100);
    send_at(conn, data, 300, 400);
    send_at(conn, data, 400, 500);
  endtask

  // The genuine frame is held 20,000 cycles before the forged one arrives
  task automatic long_held();
    hd_ref_conn conn;
    bytes_t data = place(ref_filler(400), 220, GENUINE);
    bytes_t forged = place(forge(data, 150, 250), 160, FORGED);
    open_conn(conn);
    send_at(conn, data, 100, 200);
    h.wait_cycles(20_000);
    send_at(conn, forged, 150, 300);
    send_at(conn, data, 0, 100);
    send_at(conn, data, 200, 400);
  endtask

  // A [100, 200) first, C [240, 340) second, B [150, 260) last with other
  // bytes on [150, 200): B is dropped, and C is kept behind the hole that
  // only B covered, which is announced as a skipped range from A's end
  task automatic drop_over_hole();
    hd_ref_conn conn;
    bytes_t data = place(place(ref_filler(400), 180, GENUINE), 300, GENUINE);
    bytes_t forged = place(forge(data, 150, 200), 165, FORGED);
    open_conn(conn);
    send_at(conn, data, 100, 200);
    send_at(conn, data, 240, 340);
    send_at(conn, forged, 150, 260);
    send_at(conn, data, 0, 100);
    send_at(conn, data, 340, 400);
  endtask

  // Two runs, the first ending in a dropped frame, released by an RST at
  // the scan point: A [100, 200) first, B [150, 250) later with other
  // bytes, D [300, 400) in a run of its own
  task automatic release_after_drop();
    hd_ref_conn conn;
    bytes_t data = place(place(ref_filler(400), 150, GENUINE), 350, GENUINE);
    bytes_t forged = place(forge(data, 150, 250), 210, FORGED);
    open_conn(conn);
    send_at(conn, data, 100, 200);
    send_at(conn, forged, 150, 250);
    send_at(conn, data, 300, 400);
    put(conn.segment(0, 8'h04, '{}, conn.client_isn + 1, 0));
  endtask

  // W [100, 200) first, Y [180, 300) second with other bytes on [180, 200),
  // X [150, 250) last, equal to W and differing from Y: X is dropped for Y,
  // and Y must then be compared with W and dropped too
  task automatic after_dropped_first();
    hd_ref_conn conn;
    bytes_t data = place(ref_filler(400), 260, GENUINE);
    bytes_t forged = place(forge(data, 180, 200), 182, FORGED);
    open_conn(conn);
    send_at(conn, data, 100, 200);
    send_at(conn, forged, 180, 300);
    send_at(conn, data, 150, 250);
    send_at(conn, data, 0, 100);
    send_at(conn, data, 200, 300);
    send_at(conn, data, 300, 400);
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  task automatic run();
    string no_lines[$];
    int alerts[bit [31:0]];
    h.reset_dut();
    ref_start(10);

    behind_drop();
    drop_ahead();
    later_below();
    past_neighbour();
    long_held();
    drop_over_hole();
    release_after_drop();
    after_dropped_first();
    settle(1500);
    reasm_check(no_lines);

    // Conflict alerts by flow, against the cases' own count
    foreach (sb.got_events[e]) begin
      if (sb.got_events[e].hdr.kind == EVENT_ALERT && sb.got_events[e].hdr.reason == ALERT_CONFLICT)
        alerts[sb.got_events[e].hdr.flow_id]++;
    end
    begin
      int want[8] = '{2, 1, 1, 1, 1, 1, 1, 2};
      int number = 0;
      foreach (model.flow_order[i]) begin
        hd_ref_flow flow = model.flows[model.flow_order[i]];
        int got = alerts.exists(flow.desc.flow_id) ? alerts[flow.desc.flow_id] : 0;
        if (number < 8 && got != want[number]) begin
          sb.error($sformatf("case %0d (flow %08x): %0d conflict alerts, expected %0d", number,
                             flow.desc.flow_id, got, want[number]));
        end
        if (flow.verdict != VERDICT_FORWARD) begin
          sb.error($sformatf("case %0d: the model scanned forged bytes", number));
        end
        number++;
      end
    end
    sb.note($sformatf("CONFLICTS %0d, UNCHECKED %0d, HELD_SEGMENTS %0d, ended at cycle %0d",
                      counters[CNT_CONFLICTS], counters[CNT_UNCHECKED],
                      counters[CNT_HELD_SEGMENTS], h.cycles));
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
