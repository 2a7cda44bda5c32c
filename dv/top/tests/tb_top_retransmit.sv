// =============================================================================
// tb_top_retransmit.sv: changed retransmission below the scan point
// =============================================================================

`timescale 1ns / 1ps

module tb_top_retransmit;
  hd_tb_harness #(.MAX_CYCLES(2_000_000)) h ();

  `include "dv/top/tests/hd_ref_test.svh"

  // Both ends use TCP timestamps. The first copy of a segment carries an old
  // timestamp and harmless bytes; the second copy has the same range and a
  // drop pattern. The requirement is an alert on the conflicting bytes and no
  // unscanned forwarding of the second copy: it must be dropped, or scanned
  // so that its hit is reported.
  task automatic run();
    hd_ref_pkt pkt = new();
    hd_ref_conn conn;
    bytes_t harmless;
    bytes_t attack;
    hd_frame second;
    bit second_left = 0;
    bit conflict_alert = 0;
    bit hit_reported = 0;
    bit [31:0] flow_id;
    h.reset_dut();
    ref_start(10);

    pkt.src = 128'(32'h0A50_0001);
    pkt.dst = 128'(32'h0A51_0001);
    pkt.sport = 16'd33000;
    pkt.dport = 16'd80;
    pkt.ts_valid = 1'b1;
    pkt.ts_value = 32'd5000;
    pkt.ts_echo = 32'd0;
    conn = new(pkt, 32'h7000_0000, 32'h3000_0000);
    conn.server.ts_value = 32'd9000;
    put(conn.syn());
    put(conn.syn_ack());
    put(conn.ack());
    put(conn.data(0, ref_filler(100)));

    harmless = ref_filler(64);
    attack   = harmless;
    foreach (automaton.patterns[4][i]) attack[20+i] = automaton.patterns[4][i];
    conn.client.ts_value = 32'd10;
    put(conn.data_at(0, harmless, 100));
    conn.client.ts_value = 32'd5100;
    second = frame_of(conn.data_at(0, attack, 100));
    h.send(second);
    put(conn.ack(1));

    settle(3000);
    drain_rings();
    flow_id = ref_parse(second.data, cfg).flow_id;
    foreach (h.tx_frames[i]) if (h.tx_frames[i].id == second.id) second_left = 1'b1;
    foreach (sb.got_events[i]) begin
      if (sb.got_events[i].hdr.kind == EVENT_ALERT && sb.got_events[i].hdr.reason ==
          ALERT_CONFLICT && sb.got_events[i].hdr.flow_id == flow_id) begin
        conflict_alert = 1'b1;
      end
    end
    foreach (sb.got_blocks[b]) begin
      if (sb.got_blocks[b].flow_id == flow_id && sb.got_blocks[b].ts == longint'(second.ts)) begin
        hit_reported = 1'b1;
      end
    end
    if (!conflict_alert) sb.error("no conflicting-overlap alert for the changed retransmission");
    if (second_left && !hit_reported) sb.error("changed retransmission forwarded unscanned");
    ref_finish();
  endtask

  initial run();
endmodule
