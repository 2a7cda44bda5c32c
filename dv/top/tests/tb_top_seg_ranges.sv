// =============================================================================
// tb_top_seg_ranges.sv: unused ranges of an eviction record
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_seg_ranges;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(1_500_000)))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_reasm_test.svh"

  // Scan point 100 and [300, 500) held in one direction, then an RST at
  // the scan point; the release record has one range
  task automatic release_one(int number, bit from_server);
    hd_ref_pkt ends = new();
    hd_ref_conn conn;
    bytes_t data = ref_filler(500);
    ends.src = 128'(32'h0AE0_0000 + number);
    ends.dst = 128'(32'h0AE1_0001);
    ends.sport = 16'(39500 + number);
    ends.dport = 16'd443;
    conn = new(ends, 32'h0A00_0000 * (number + 1), 32'h1600_0000 + 32'(number));
    put(conn.syn());
    put(conn.syn_ack());
    put(conn.ack());
    put(conn.data_at(from_server, data[0:99], 0));
    put(conn.data_at(from_server, data[300:499], 300));
    put(conn.segment(from_server, 8'h04, '{},
                     (from_server ? conn.server_isn : conn.client_isn) + 1 + 100, 0));
  endtask

  task automatic run();
    string no_lines[$];
    int records = 0;
    h.reset_dut();
    ref_start(10);

    release_one(0, 1'b0);
    release_one(1, 1'b1);
    settle(1000);
    reasm_check(no_lines);

    // Every range past the valid ones is zero
    foreach (sb.got_events[e]) begin
      hd_evict_body_t body = hd_evict_body_t'(sb.got_events[e].body);
      if (sb.got_events[e].hdr.kind != EVENT_EVICTION) continue;
      records++;
      for (int r = 0; r < HOLDER_RUNS; r++) begin
        if (!body.ranges[r].valid && body.ranges[r] != '0) begin
          sb.error($sformatf("flow %08x range %0d: %016x, expected zero",
                             sb.got_events[e].hdr.flow_id, r, body.ranges[r]));
        end
      end
    end
    if (records != 2) sb.error($sformatf("%0d eviction records, expected 2", records));
    sb.note($sformatf("ended at cycle %0d", h.cycles));
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
