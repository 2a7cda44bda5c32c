// =============================================================================
// tb_top_ret_error.sv: retainer read error and the next comparison
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_ret_error;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(1_500_000)))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_ret_test.svh"

  localparam int PAGES = 4096;
  localparam int STREAM_BYTES = 1000;
  localparam int SEGMENT_BYTES = 500;
  localparam int RESEND_FIRST = 100;
  localparam int RESEND_LAST = 300;
  localparam int WAIT_CYCLES = 20_000;

  // ---------------------------------------------------------------------------
  // Retainer line errors
  // ---------------------------------------------------------------------------

  localparam bit [39:0] RETAINERS = RETAIN_BASE + 40'(4096) * PAGES;
  localparam bit [39:0] RETAINERS_END = RETAINERS + 40'(1024) * PAGES;

  bit arm_read = 1'b0;
  bit [39:0] failed_line = '0;

  always @(posedge h.clk) begin
    if (arm_read && h.m_axi_hbm_arvalid && h.m_axi_hbm_arready &&
        h.m_axi_hbm_araddr >= RETAINERS && h.m_axi_hbm_araddr < RETAINERS_END) begin
      h.hbm_inject_error(h.m_axi_hbm_araddr, 1'b0, 1);
      failed_line = h.m_axi_hbm_araddr;
      arm_read = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Connections
  // ---------------------------------------------------------------------------

  bytes_t streams[hd_ref_conn];

  function automatic hd_ref_conn connection(int number, bit [31:0] client_isn);
    hd_ref_pkt ends = new();
    hd_ref_conn conn;
    bytes_t literal = automaton.patterns[3];
    ends.src = 128'(32'h0AC0_0000 + number);
    ends.dst = 128'(32'h0AC1_0001);
    ends.sport = 16'(38000 + number);
    ends.dport = 16'd443;
    conn = new(ends, client_isn, 32'h2300_0000 + 32'(number));
    streams[conn] = ref_filler(STREAM_BYTES + 200);
    foreach (literal[k]) streams[conn][STREAM_BYTES+50+k] = literal[k];
    return conn;
  endfunction

  function automatic bytes_t client_data(hd_ref_conn conn, int first, int last);
    return conn.data_at(0, streams[conn][first:last-1], first);
  endfunction

  // A frame's departure within a limit
  task automatic wait_sent(int id, int limit, output bit sent);
    sent = 1'b0;
    for (int waited = 0; waited < limit && !sent; waited += 100) begin
      h.wait_cycles(100);
      foreach (h.tx_frames[i]) if (h.tx_frames[i].id == id) sent = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  task automatic run();
    hd_ref_conn a;
    hd_ref_conn b;
    hd_ref_conn both[2];
    int resend_id;
    int later_id;
    bit sent;
    h.reset_dut();
    retain_setup(RETAIN_WINDOW_MAX, PAGES, 0);
    ref_start(10);

    // Offset 500 of connection A starts a 4 KB page of sequence space
    a = connection(0, 32'h0420_1000 - 32'd501);
    b = connection(1, 32'h0730_0000);
    both = '{a, b};
    foreach (both[c]) begin
      put(both[c].syn());
      put(both[c].syn_ack());
      put(both[c].ack());
      for (int at = 0; at < STREAM_BYTES; at += SEGMENT_BYTES) begin
        put(client_data(both[c], at, at + SEGMENT_BYTES));
      end
    end
    settle(1000);

    // A's comparison meets the error on its retainer line
    arm_read = 1'b1;
    put(client_data(a, RESEND_FIRST, RESEND_LAST));
    wait_rx();
    h.wait_cycles(3000);
    if (arm_read) sb.error("no retainer line read for A's resend");
    arm_read = 1'b0;
    sb.note($sformatf("retainer line %010x answered SLVERR", failed_line));

    // B's exact resend is a retransmission, and B goes on
    resend_id = next_id;
    put(client_data(b, RESEND_FIRST, RESEND_LAST));
    wait_sent(resend_id, WAIT_CYCLES, sent);
    if (!sent) sb.error($sformatf("B's resend not sent within %0d cycles", WAIT_CYCLES));
    later_id = next_id;
    put(client_data(b, STREAM_BYTES, STREAM_BYTES + 200));
    wait_sent(later_id, WAIT_CYCLES, sent);
    if (!sent) sb.error($sformatf("B's next segment not sent within %0d cycles", WAIT_CYCLES));
    settle(1000, 40_000);

    drain_rings();
    read_counters();
    if (counters[CNT_RETRANSMIT] < 1) begin
      sb.error($sformatf("RETRANSMIT %0d, B's resend not counted", counters[CNT_RETRANSMIT]));
    end
    if (counters[CNT_TX_FRAMES] + counters[CNT_DROP_FRAMES] != counters[CNT_RX_FRAMES]) begin
      sb.error($sformatf("RX_FRAMES %0d, TX_FRAMES %0d, DROP_FRAMES %0d",
                         counters[CNT_RX_FRAMES], counters[CNT_TX_FRAMES],
                         counters[CNT_DROP_FRAMES]));
    end
    foreach (sb.got_events[e]) sb.note(hd_ref_scoreboard::event_text(sb.got_events[e]));
    sb.note($sformatf("%0d frames in, %0d out, ended at cycle %0d", h.rx_frames.size(),
                      h.tx_frames.size(), h.cycles));
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
