// =============================================================================
// tb_top_jumbo_pages.sv: frame-store pages at 9,000 B line rate
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_jumbo_pages;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(3_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_refuse_test.svh"

  localparam int FLOWS = 96;
  localparam int FRAMES = 160;
  localparam int JUMBO = 9000;
  localparam int STORE_PAGES = 2048;
  localparam real TARGET_GBPS = 100.0;
  localparam real MARGIN = 0.99;

  task automatic run();
    hd_ref_pkt flows[FLOWS];
    int in_before;
    int out_before;
    longint in_wire_bytes = 0;
    real in_ns;
    real in_gbps;
    bit [31:0] pages;
    bit [31:0] pages_before;
    longint insert_stalls;
    h.reset_dut();
    ref_start(12);

    // Records are inserted by 60 B frames first, so every 9,000 B frame
    // below is a context miss that reads HBM; both phases arrive at 100 Gb/s
    h.rx_line_rate = 1'b1;
    for (int f = 0; f < FLOWS; f++) begin
      flows[f] = new();
      flows[f].ipv6 = (f % 4 == 0);
      flows[f].src = flows[f].ipv6 ? {96'h2001_0DB8_0000_0000_0000_0040, 32'(f)} :
          128'(32'h0A90_0000 + f);
      flows[f].dst = flows[f].ipv6 ? {96'h2001_0DB8_0000_0000_0000_0041, 32'h1} :
          128'(32'h0A91_0001);
      flows[f].sport = 16'(20000 + f);
      flows[f].dport = 16'd4791;
      flows[f].payload = ref_filler(18);
      put(flows[f].build());
    end
    settle(3000);
    h.csr_read(CSR_PAGES, pages_before);
    insert_stalls = h.rx_stall_cycles;

    // Flows in turn, so no flow has two frames in flight (a frame every
    // 69 us against a 21 us scan); every 16th frame holds one of the
    // patterns without the drop action
    in_before = h.rx_frames.size();
    out_before = h.tx_frames.size();
    for (int n = 0; n < FRAMES; n++) begin
      hd_ref_pkt pkt = (n / FLOWS % 2) ? flows[n%FLOWS].reply() : flows[n%FLOWS].clone();
      pkt.payload = ref_filler(JUMBO - (pkt.ipv6 ? 62 : 42));
      if (n % 16 == 0) begin
        bytes_t literal = automaton.patterns[n/16%4];
        foreach (literal[i]) pkt.payload[4000+i] = literal[i];
      end
      put(pkt.build());
    end
    settle(20000, 1_000_000);
    h.rx_line_rate = 1'b0;
    h.csr_read(CSR_PAGES, pages);

    for (int i = in_before; i < h.rx_frames.size(); i++) begin
      in_wire_bytes += longint'(h.rx_frames[i].data.size() + 24);
    end
    in_ns = real'(h.rx_frames[$].ts - h.rx_frames[in_before].ts) +
        real'(h.rx_frames[$].data.size() + 24) * 8.0 / TARGET_GBPS;
    in_gbps = 8.0 * real'(in_wire_bytes) / in_ns;
    $display("%s: %0d frames of %0d B in, %0d out, taken %0.1f Gb/s, stall cycles %0d, %s %0d",
             h.test, h.rx_frames.size() - in_before, JUMBO, h.tx_frames.size() - out_before,
             in_gbps, h.rx_stall_cycles - insert_stalls, "peak pages", pages[31:16]);

    if (pages_before[31:16] >= pages[31:16]) begin
      sb.error($sformatf("peak pages %0d did not rise above %0d of the insert phase", pages[31:16],
                         pages_before[31:16]));
    end
    if (32'(pages[31:16]) > STORE_PAGES) begin
      sb.error($sformatf("peak pages %0d above the store's %0d", pages[31:16], STORE_PAGES));
    end
    if (insert_stalls != 0) begin
      sb.error($sformatf("ingress stalled %0d cycles in the insert phase", insert_stalls));
    end
    if (h.rx_stall_cycles != insert_stalls) begin
      sb.error($sformatf("ingress stalled %0d cycles in the 9,000 B phase",
                         h.rx_stall_cycles - insert_stalls));
    end
    if (h.tx_frames.size() - out_before != FRAMES) begin
      sb.error($sformatf("%0d of %0d frames left", h.tx_frames.size() - out_before, FRAMES));
    end
    if (in_gbps < TARGET_GBPS * MARGIN) begin
      sb.error($sformatf("%0.1f Gb/s taken, below the %0.0f Gb/s target", in_gbps, TARGET_GBPS));
    end
    refusal_check();
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
