// =============================================================================
// tb_top_fast_flow.sv: one 10 Gb/s flow beside line-rate traffic
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_fast_flow;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(8_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"

  localparam int FRAMES = 1500;

  task automatic run();
    hd_ref_pkt fast = new();
    hd_ref_traffic traffic;
    string fast_key;
    int fast_sent = 0;
    int fast_out = 0;
    h.reset_dut();
    ref_start(12);

    fast.src = 128'(32'h0A30_0001);
    fast.dst = 128'(32'h0A31_0001);
    fast.sport = 16'd5555;
    fast.dport = 16'd6666;
    traffic = new(automaton);
    traffic.size = SIZE_IMIX;
    traffic.tcp_pct = 0;
    traffic.add_flows(400, 40);

    // Every tenth frame is a 1,500 B frame of the fast flow, about 10 Gb/s
    // of the 100 Gb/s offered
    h.rx_line_rate = 1'b1;
    for (int n = 0; n < FRAMES; n++) begin
      if (n % 10 == 0) begin
        fast.payload = ref_filler(1500 - 42);
        put(fast.build());
        fast_sent++;
      end else begin
        put(traffic.next());
      end
    end
    settle(2000);

    // The fast flow may lose frames at its reference cap; every other frame
    // is checked as usual
    ref_run_model();
    fast_key = ref_parse(fast.build(), cfg).key_text;
    foreach (model.expects[i]) begin
      if (model.expects[i].flow == fast_key) model.expects[i].any_outcome = 1'b1;
    end
    model.flows[fast_key].unchecked = 1'b1;
    ref_compare(1'b0, 1'b1);
    read_counters();
    foreach (h.tx_frames[i]) begin
      if (ref_parse(h.tx_frames[i].data, cfg).key_text == fast_key) fast_out++;
    end
    if (h.rx_stall_cycles != 0)
      sb.error($sformatf("ingress stalled %0d cycles", h.rx_stall_cycles));
    // The fast flow loses frames at its reference cap or above its page
    // share; DROP_FRAMES counts both, beside the other flows' own drops
    if (counters[CNT_DROP_FRAMES] - model.counters[CNT_DROP_FRAMES] !=
        longint'(fast_sent - fast_out)) begin
      sb.error($sformatf("DROP_FRAMES %0d with %0d expected of other flows, fast flow lost %0d",
                         counters[CNT_DROP_FRAMES], model.counters[CNT_DROP_FRAMES],
                         fast_sent - fast_out));
    end
    sb.check_lookups(counters);
    if (counters[CNT_REF_CAP_DROPS] + counters[CNT_PAGE_LIMIT_DROPS] !=
        longint'(fast_sent - fast_out)) begin
      sb.error($sformatf("REF_CAP_DROPS %0d + PAGE_LIMIT_DROPS %0d, fast flow lost %0d",
                         counters[CNT_REF_CAP_DROPS], counters[CNT_PAGE_LIMIT_DROPS],
                         fast_sent - fast_out));
    end
    sb.note(
        $sformatf(
        "fast flow: %0d sent, %0d left; stall cycles %0d", fast_sent, fast_out, h.rx_stall_cycles));
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
