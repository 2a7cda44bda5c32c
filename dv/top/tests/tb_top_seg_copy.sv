// =============================================================================
// tb_top_seg_copy.sv: held copies that start inside a run
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_seg_copy;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(1_500_000)))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_reasm_test.svh"

  int flows = 0;

  // Scan point 100, a run of [300, 400) and [400, 500), then a copy of the
  // given range with the same bytes and the fill
  task automatic copy_in_run(int first, int last);
    hd_ref_pkt ends = new();
    hd_ref_conn conn;
    bytes_t data = ref_filler(600);
    bytes_t literal = automaton.patterns[2];
    int number = flows++;
    foreach (literal[k]) data[360+k] = literal[k];
    ends.src = 128'(32'h0AD0_0000 + number);
    ends.dst = 128'(32'h0AD1_0001);
    ends.sport = 16'(39000 + number);
    ends.dport = 16'd443;
    conn = new(ends, 32'h0900_0000 * (number + 1), 32'h1500_0000 + 32'(number));
    put(conn.syn());
    put(conn.syn_ack());
    put(conn.ack());
    put(conn.data_at(0, data[0:99], 0));
    put(conn.data_at(0, data[300:399], 300));
    put(conn.data_at(0, data[400:499], 400));
    put(conn.data_at(0, data[first:last-1], first));
    put(conn.data_at(0, data[100:299], 100));
    put(conn.data_at(0, data[500:599], 500));
  endtask

  task automatic run();
    string no_lines[$];
    h.reset_dut();
    ref_start(10);

    copy_in_run(300, 400);
    copy_in_run(350, 450);
    copy_in_run(320, 380);
    settle(1000);
    reasm_check(no_lines);
    if (model.counters[CNT_UNCHECKED] != 0) begin
      sb.error($sformatf("model answers %0d holds UNCHECKED", model.counters[CNT_UNCHECKED]));
    end
    sb.note($sformatf("UNCHECKED %0d, HELD_SEGMENTS %0d, ended at cycle %0d",
                      counters[CNT_UNCHECKED], counters[CNT_HELD_SEGMENTS], h.cycles));
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
