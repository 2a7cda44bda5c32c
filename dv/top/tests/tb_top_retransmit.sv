// =============================================================================
// tb_top_retransmit.sv: changed retransmission after a PAWS discard
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_retransmit;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(2_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_ret_test.svh"

  // Both ends use TCP timestamps. The first copy of bytes 1000 to 1099
  // carries an old timestamp, so the receiver discards it under PAWS after
  // the block has scanned and forwarded it. The second copy carries a
  // current timestamp and a drop pattern.
  task automatic run();
    hd_ref_pkt pkt = new();
    hd_ref_conn conn;
    bytes_t harmless;
    bytes_t attack;
    hd_frame changed;
    hd_frame equal;
    hd_frame late;
    bit [31:0] flow_id;
    int conflict_alerts = 0;
    h.reset_dut();
    retain_setup(RETAIN_WINDOW_MAX, 1 << 20, 0);
    ref_start(10);
    model.retain = retain_model(RETAIN_WINDOW_MAX, 1 << 20);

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
    put(conn.data(0, ref_filler(1000)));

    // First copy, old timestamp
    harmless = ref_filler(100);
    attack   = harmless;
    foreach (automaton.patterns[4][i]) attack[20+i] = automaton.patterns[4][i];
    conn.client.ts_value = 32'd10;
    put(conn.data(0, harmless));

    // Changed copy with a current timestamp, then an equal one
    conn.client.ts_value = 32'd5100;
    changed = frame_of(conn.data_at(0, attack, 1000));
    h.send(changed);
    equal = frame_of(conn.data_at(0, harmless, 1000));
    h.send(equal);

    // Once the receiver acknowledges the range, a changed copy can only
    // leave without its payload
    put(conn.ack(1));
    late = frame_of(conn.data_at(0, attack, 1000));
    h.send(late);

    settle(3000);
    ret_check();
    check_stripped();

    // The same outcomes, stated without the model
    flow_id = ref_parse(changed.data, cfg).flow_id;
    foreach (sb.got_events[i]) begin
      if (sb.got_events[i].hdr.kind == EVENT_ALERT && sb.got_events[i].hdr.reason ==
          ALERT_CONFLICT && sb.got_events[i].hdr.flow_id == flow_id) begin
        conflict_alerts++;
      end
    end
    if (conflict_alerts != 1) begin
      sb.error($sformatf("%0d conflicting-overlap alerts for the flow, expected 1", conflict_alerts
               ));
    end
    foreach (h.tx_frames[i]) begin
      hd_ref_desc out = ref_parse(h.tx_frames[i].data, cfg);
      if (h.tx_frames[i].id == changed.id) sb.error("changed copy forwarded");
      if (h.tx_frames[i].id == late.id && out.payload_len != 0) begin
        sb.error(
            $sformatf(
            "changed copy below the acknowledgement left with %0d payload bytes", out.payload_len));
      end
    end
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
