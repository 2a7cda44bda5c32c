// =============================================================================
// tb_top_seg_inside.sv: held copies that start inside longer runs
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_seg_inside;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(1_500_000)))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_reasm_test.svh"

  localparam int GENUINE = 3;
  localparam int FORGED = 2;

  typedef struct {
    int first;
    int last;
    bit changed;
  } copy_t;

  int flows = 0;
  bit changed_flow[bit [31:0]];

  // Scan point 0, a run of frames of 100 bytes from 100, then each copy,
  // then the in-order segment and the rest of the stream. A changed copy
  // carries other bytes from its start and the forged literal.
  task automatic copies_in_run(int frames, copy_t copies[$]);
    hd_ref_pkt ends = new();
    hd_ref_conn conn;
    int length = 100 * (frames + 2);
    bytes_t data = ref_filler(length);
    bytes_t literal = automaton.patterns[GENUINE];
    int number = flows++;
    foreach (literal[k]) data[248+k] = literal[k];
    ends.src = 128'(32'h0AF0_0000 + number);
    ends.dst = 128'(32'h0AF1_0001);
    ends.sport = 16'(43000 + number);
    ends.dport = 16'd443;
    conn = new(ends, 32'h0B00_0000 * (number + 1) + 32'd3, 32'h2700_0000 + 32'(number));
    put(conn.syn());
    put(conn.syn_ack());
    put(conn.ack());
    for (int f = 1; f <= frames; f++) put(conn.data_at(0, data[100*f:100*f+99], 100 * f));
    foreach (copies[c]) begin
      bytes_t copy = data[copies[c].first:copies[c].last-1];
      if (copies[c].changed) begin
        bytes_t forged = automaton.patterns[FORGED];
        foreach (copy[k]) copy[k] ^= 8'h42;
        foreach (forged[k]) copy[4+k] = forged[k];
        changed_flow[ref_parse(conn.syn(), cfg).flow_id] = 1'b1;
      end
      put(conn.data_at(0, copy, copies[c].first));
    end
    put(conn.data_at(0, data[0:99], 0));
    put(conn.data_at(0, data[100*(frames+1):length-1], 100 * (frames + 1)));
  endtask

  task automatic run();
    string no_lines[$];
    int conflicts[bit [31:0]];
    h.reset_dut();
    ref_start(10);

    // Three frames: copies inside the first, across the middle, from inside
    // the second; four frames: a copy from inside the second to the fourth
    copies_in_run(3, '{'{150, 250, 0}});
    copies_in_run(3, '{'{150, 250, 1}});
    copies_in_run(3, '{'{220, 380, 0}});
    copies_in_run(3, '{'{250, 350, 1}});
    copies_in_run(4, '{'{230, 470, 0}});
    copies_in_run(4, '{'{260, 340, 1}, '{120, 180, 0}});
    settle(1000);
    reasm_check(no_lines);

    // Alerts only where a copy differs, exactly one each, and no copy refused
    foreach (sb.got_events[e]) begin
      if (sb.got_events[e].hdr.kind == EVENT_ALERT) conflicts[sb.got_events[e].hdr.flow_id]++;
    end
    foreach (model.flow_order[i]) begin
      bit [31:0] flow_id = model.flows[model.flow_order[i]].desc.flow_id;
      int got = conflicts.exists(flow_id) ? conflicts[flow_id] : 0;
      int want = changed_flow.exists(flow_id) ? 1 : 0;
      if (got != want) sb.error($sformatf("flow %08x: %0d alerts, expected %0d", flow_id, got, want));
    end
    if (counters[CNT_UNCHECKED] != 0) sb.error($sformatf("UNCHECKED %0d", counters[CNT_UNCHECKED]));
    if (model.counters[CNT_UNCHECKED] != 0) sb.error("the model refused a copy as unchecked");
    sb.note($sformatf("CONFLICTS %0d, HELD_SEGMENTS %0d, ended at cycle %0d",
                      counters[CNT_CONFLICTS], counters[CNT_HELD_SEGMENTS], h.cycles));
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
