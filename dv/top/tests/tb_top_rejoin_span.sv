// =============================================================================
// tb_top_rejoin_span.sv: rejoin sweeps measured against the slot write
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_rejoin_span;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(6_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"

  localparam int SWEEP = 280;

  // Key-line addresses of the flow under test and the time of the first
  // write to one of them
  bit     [39:0] watch      [$];
  longint        written_ns;

  always @(posedge h.clk) begin
    if (h.m_axi_hbm_awvalid && h.m_axi_hbm_awready && written_ns < 0) begin
      foreach (watch[i]) if (h.m_axi_hbm_awaddr == watch[i]) written_ns = longint'(h.time_ns);
    end
  end

  task automatic arm(bytes_t frame);
    hd_ref_desc desc = ref_parse(frame, cfg);
    watch = '{
        40'(slot_addr(2 * desc.bucket1)),
        40'(slot_addr(2 * desc.bucket1 + 1)),
        40'(slot_addr(2 * desc.bucket2)),
        40'(slot_addr(2 * desc.bucket2 + 1))
    };
    written_ns = -1;
  endtask

  // Arrival of the frame put last, against the slot write; both in ns
  task automatic place(string what, int gap, ref int ahead, ref int behind);
    wait_rx();
    fork
      wait (written_ns >= 0);
      h.wait_cycles(20_000);
    join_any
    disable fork;
    if (written_ns < 0) begin
      sb.error($sformatf("%s, gap %0d: no write to the flow's key line", what, gap));
    end else if (longint'(h.rx_frames[$].ts) <= written_ns) begin
      ahead++;
    end else begin
      behind++;
    end
  endtask

  task automatic run();
    int ahead = 0;
    int behind = 0;
    h.reset_dut();
    ref_start(11);

    // Insert: a new UDP flow's first frame, then a frame of the other
    // direction after every gap of 0 to SWEEP - 1 cycles
    for (int gap = 0; gap < SWEEP; gap++) begin
      hd_ref_pkt pkt = new();
      pkt.src = 128'(32'h0AA0_0000 + gap);
      pkt.dst = 128'(32'h0AA1_0001);
      pkt.sport = 16'(30000 + gap);
      pkt.dport = 16'd9998;
      pkt.payload = ref_filler(24);
      arm(pkt.build());
      put(pkt.build());
      wait_rx();
      h.wait_cycles(gap);
      pkt = pkt.reply();
      pkt.payload = {ref_filler(gap % 11), automaton.patterns[2]};
      put(pkt.build());
      place("insert", gap, ahead, behind);
    end
    sb.note($sformatf("insert: second frame before the key-line write %0d times, after %0d",
                      ahead, behind));
    if (ahead == 0 || behind == 0) sb.error("insert sweep does not span the key-line write");
    settle(1000);

    // Delete: the last ACK of a FIN teardown, then a late ACK after every
    // gap of 0 to SWEEP - 1 cycles
    ahead = 0;
    behind = 0;
    for (int gap = 0; gap < SWEEP; gap++) begin
      hd_ref_pkt  pkt = new();
      hd_ref_conn conn;
      pkt.src = 128'(32'h0AA2_0000 + gap);
      pkt.dst = 128'(32'h0AA3_0001);
      pkt.sport = 16'(40000 + gap);
      pkt.dport = 16'd8080;
      conn = new(pkt, 32'h0700_0000 + gap, 32'h9000_0000 - gap);
      put(conn.syn());
      put(conn.syn_ack());
      put(conn.ack());
      put(conn.data(0, ref_filler(40)));
      wait_rx();
      h.wait_cycles(500);
      put(conn.fin(0));
      put(conn.fin(1));
      wait_rx();
      h.wait_cycles(300);
      arm(conn.ack(0));
      put(conn.ack(0));
      wait_rx();
      h.wait_cycles(gap);
      put(conn.ack(1));
      place("delete", gap, ahead, behind);
    end
    sb.note($sformatf("delete: late ACK before the key-line write %0d times, after %0d", ahead,
                      behind));
    if (ahead == 0 || behind == 0) sb.error("delete sweep does not span the key-line write");

    settle(1000);
    ref_check();
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
