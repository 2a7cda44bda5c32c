// =============================================================================
// tb_top_reasm_fill.sv: hole fill read back beside 9,000 B line rate
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_reasm_fill;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(3_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_reasm_test.svh"

  localparam int JUMBO_FLOWS = 40;
  localparam int JUMBO = 9000;
  localparam int HELD_FRAMES = 3;
  localparam int HELD_BYTES = 4000;
  localparam int FILL_BYTES = 1000;
  localparam int STORE_PAGES = 2048;

  task automatic run();
    string lines[$];
    bit benign[bit [31:0]];
    hd_ref_pkt ends = new();
    hd_ref_conn conn;
    bytes_t data;
    bit [31:0] pages;
    int length = FILL_BYTES + HELD_FRAMES * HELD_BYTES;
    h.reset_dut();
    ref_start(10);

    // The holding flow: every held frame has a literal across its start
    ends.src = 128'(32'h0AB0_0001);
    ends.dst = 128'(32'h0AB1_0001);
    ends.sport = 16'd41000;
    ends.dport = 16'd80;
    conn = new(ends, 32'hFFFF_FF00, 32'h2222_0000);
    data = ref_filler(length);
    for (int f = 0; f < HELD_FRAMES; f++) begin
      bytes_t literal = automaton.patterns[0];
      foreach (literal[k]) data[FILL_BYTES+f*HELD_BYTES-3+k] = literal[k];
    end
    put(conn.syn());
    put(conn.syn_ack());
    put(conn.ack());
    for (int f = HELD_FRAMES - 1; f >= 0; f--) begin
      int first = FILL_BYTES + f * HELD_BYTES;
      put(conn.data_at(0, data[first:first+HELD_BYTES-1], first));
    end
    settle(2000);

    // 9,000 B frames of other flows at 100 Gb/s, with the fill among them
    // once the frame store holds its line-rate share of pages
    h.rx_line_rate = 1'b1;
    for (int n = 0; n < JUMBO_FLOWS; n++) begin
      hd_ref_pkt pkt = new();
      pkt.src = 128'(32'h0AB2_0000 + n);
      pkt.dst = 128'(32'h0AB3_0001);
      pkt.sport = 16'(42000 + n);
      pkt.dport = 16'd4791;
      pkt.payload = ref_filler(JUMBO - 42);
      if (n % 8 == 3) begin
        bytes_t literal = automaton.patterns[1];
        foreach (literal[k]) pkt.payload[100+k] = literal[k];
      end
      put(pkt.build());
      if (n == JUMBO_FLOWS / 2) put(conn.data_at(0, data[0:FILL_BYTES-1], 0));
    end

    settle(4000, 400_000);
    h.csr_read(CSR_PAGES, pages);
    reasm_check(lines);
    benign[ref_parse(conn.ack(), cfg).flow_id] = 1'b1;
    check_capture(benign);
    sb.note($sformatf(
            "peak %0d frame-store pages, %0d ingress stall cycles", pages[31:16], h.rx_stall_cycles
            ));
    if (h.rx_stall_cycles != 0) sb.error("ingress stalled");
    if (pages[31:16] > STORE_PAGES) sb.error("peak pages above the frame store");
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
