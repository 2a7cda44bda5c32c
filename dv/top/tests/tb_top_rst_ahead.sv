// =============================================================================
// tb_top_rst_ahead.sv: RST ahead of the scan point, then at it
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_rst_ahead;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(3_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"

  // Checks that the flow's record is in HBM with the model's lines
  task automatic check_kept(hd_ref_conn conn);
    hd_ref_flow flow;
    ref_run_model();
    flow = model.flow_of(conn.data_at(0, '{}, 0));
    if (flow == null || !flow.record || flow.closed) begin
      sb.error("model: the flow lost its record to an RST ahead of the scan point");
    end
    check_table();
    model = new(cfg, automaton);
  endtask

  task automatic run();
    hd_ref_pkt pkt = new();
    hd_ref_conn conn;
    hd_ref_conn bystander;
    bytes_t first;
    bytes_t second;
    bit [31:0] scan_point;
    bytes_t literal;

    cfg = new();
    cfg.window_check = 1'b1;
    h.reset_dut();
    ref_start(10);
    literal = automaton.patterns[2];

    pkt.src = 128'(32'h0A50_0001);
    pkt.dst = 128'(32'h0A51_0001);
    pkt.sport = 16'd33000;
    pkt.dport = 16'd80;
    conn = new(pkt, 32'hFFFF_FE00, 32'h2000_0000);
    put(conn.syn());
    put(conn.syn_ack());
    put(conn.ack());
    put(conn.data(0, ref_filler(200)));
    put(conn.data(1, ref_filler(100)));
    pkt.sport = 16'd33001;
    bystander = new(pkt, 32'h0300_0000, 32'h0400_0000);
    put(bystander.syn());
    put(bystander.syn_ack());
    put(bystander.ack());
    settle(1000);

    // RST at scan point + 1000, inside the window, before the data it is
    // ahead of; the data holds a literal split across its two segments
    scan_point = conn.client_seq;
    put(conn.segment(0, 8'h04, '{}, scan_point + 32'd1000, 0));
    wait_rx();
    h.wait_cycles(300);
    first = ref_filler(600);
    second = ref_filler(400);
    for (int i = 0; i < 3; i++) first[597+i] = literal[i];
    for (int i = 3; i < literal.size(); i++) second[i-3] = literal[i];
    put(conn.data(0, first));
    put(conn.data(0, second));
    put(bystander.data(0, ref_filler(80)));

    // RSTs below the scan point and one past it in the other direction
    put(conn.segment(0, 8'h04, '{}, scan_point + 32'd500, 0));
    put(conn.segment(1, 8'h04, '{}, conn.server_seq + 32'd1, 0));
    put(conn.data(1, {ref_filler(20), automaton.patterns[0]}));
    settle(1000);
    check_kept(conn);

    // RST exactly at the scan point ends the flow with one flow-end record
    if (conn.client_seq != scan_point + 32'd1000) sb.error("stimulus: scan point not at S + 1000");
    put(conn.rst(0));
    settle(1000);
    put(bystander.data(1, {automaton.patterns[1], ref_filler(30)}));
    settle(1000);

    ref_check();
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
