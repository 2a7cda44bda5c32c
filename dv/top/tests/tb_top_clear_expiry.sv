// =============================================================================
// tb_top_clear_expiry.sv: table clear while expiry tasks are in flight
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_clear_expiry;
  `HD_TOP_HARNESS(#(
      .MAX_CYCLES(1_000_000)
  ))

  `include "dv/top/tests/hd_ref_test.svh"

  localparam int unsigned TICK = 200;
  localparam int unsigned UDP_UNITS = 6;
  localparam longint unsigned UDP_NS = 1024 * UDP_UNITS;
  localparam int unsigned LONG_UNITS = 4000;
  localparam real CYCLE_NS = 2.353;
  localparam int FLOWS = 160;
  localparam int LATER_FLOWS = 24;
  localparam int CLEAR_LIMIT = 40_000;

  function automatic bytes_t udp_frame(int number);
    hd_ref_pkt pkt = new();
    pkt.src = 128'(32'h0A7A_0000 + number);
    pkt.dst = 128'(32'h0A7B_0001);
    pkt.sport = 16'(41000 + number);
    pkt.dport = 16'd6000;
    pkt.payload = ref_filler(20 + number % 40);
    return pkt.build();
  endfunction

  task automatic run();
    bytes_t data;
    bit [31:0] status;
    int waited = 0;
    int produced = 0;
    int old_records = 0;

    h.reset_dut();
    ref_start(10);
    h.csr_write(CSR_TIMEOUT_EST, LONG_UNITS);
    h.csr_write(CSR_TIMEOUT_CLOSING, LONG_UNITS);
    h.csr_write(CSR_TIMEOUT_CLOSED, LONG_UNITS);
    h.csr_write(CSR_TIMEOUT_UDP, UDP_UNITS);
    h.csr_write(CSR_TICK_NS, TICK);

    // One frame of each flow, every one of them out of the block
    for (int n = 0; n < FLOWS; n++) put(udp_frame(n));
    wait_rx();
    while (h.tx_frames.size() < FLOWS && waited < 100_000) begin
      h.wait_cycles(20);
      waited += 20;
    end
    if (h.tx_frames.size() != FLOWS) begin
      sb.error($sformatf("%0d of %0d frames left", h.tx_frames.size(), FLOWS));
    end

    // Disable and clear once the first expiry record is out
    waited = 0;
    while (produced == 0 && waited < 200_000) begin
      h.host_read(evt_prod(), 4, data);
      produced = le32(data);
      if (produced == 0) h.wait_cycles(10);
      waited += 10;
    end
    if (produced == 0) sb.error("no expiry record before the clear");
    h.csr_write(CSR_CTRL, 32'd0);
    h.csr_write(CSR_CTRL, 32'(1 << CTRL_TABLE_CLEAR));
    sb.note($sformatf("clear started at cycle %0d with %0d record bytes out", h.cycles, produced));
    wait_status(STATUS_CLEAR_BUSY, 1'b0, CLEAR_LIMIT, "table clear with expiry tasks in flight");
    h.csr_read(CSR_STATUS, status);
    if (status[STATUS_CLEAR_BUSY]) begin
      ref_finish();
      return;
    end
    sb.note($sformatf("clear done at cycle %0d", h.cycles));

    // Records of the first flows are expiry records; the rest were dropped
    settle(1000);
    drain_rings();
    foreach (sb.got_events[e]) begin
      if (sb.got_events[e].hdr.kind != EVENT_FLOW_END || sb.got_events[e].hdr.reason != 8'd3) begin
        sb.error($sformatf("record of kind %0d reason %0d before the clear ended",
                           sb.got_events[e].hdr.kind, sb.got_events[e].hdr.reason));
      end
      old_records++;
    end
    sb.note($sformatf("%0d expiry records of the first flows", old_records));

    // New flows run and expire after the clear
    h.rx_frames.delete();
    h.tx_frames.delete();
    sb.got_blocks.delete();
    sb.got_events.delete();
    model = new(cfg, automaton);
    model.age = new(TICK);
    model.age.timeout_est = LONG_UNITS;
    model.age.timeout_closing = LONG_UNITS;
    model.age.timeout_closed = LONG_UNITS;
    model.age.timeout_udp = UDP_UNITS;
    h.csr_write(CSR_CTRL, 32'(1 << CTRL_ENABLE));
    for (int n = 0; n < LATER_FLOWS; n++) put(udp_frame(FLOWS + n));
    wait_rx();
    h.wait_cycles(int'(real'(UDP_NS + 2 * TICK + model.age.slack_ns + 1000) / CYCLE_NS));
    settle(2000);

    ref_run_model();
    model.age.finish(model, longint'(h.time_ns));
    foreach (model.age.open_text[i]) sb.error({"outcome open: ", model.age.open_text[i]});
    ref_compare(1'b0, 1'b1);
    if (sb.got_events.size() != LATER_FLOWS) begin
      sb.error($sformatf("%0d records after the clear, expected %0d expiry records",
                         sb.got_events.size(), LATER_FLOWS));
    end
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
