// =============================================================================
// tb_top_slow_writeback.sv: flows rejoin while slow write-backs are in flight
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_slow_writeback;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(8_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"

  // The gaps are kept short beside the 850 to 1,275 cycles of a memory
  // answer, so flows come back while their record writes are open, and the
  // test counts those frames instead of relying on the run's length
  localparam int FRAMES = 240;
  localparam int MAX_GAP = 800;
  localparam int MIN_REJOINS = 20;

  // Table writes open on the HBM port, from AW to B, by ID in issue order
  bit [39:0] writes_open[bit [7:0]][$];

  always @(posedge h.clk) begin
    if (!h.rst_n) begin
      writes_open.delete();
    end else begin
      if (h.m_axi_hbm_bvalid && h.m_axi_hbm_bready && writes_open.exists(h.m_axi_hbm_bid)) begin
        void'(writes_open[h.m_axi_hbm_bid].pop_front());
      end
      if (h.m_axi_hbm_awvalid && h.m_axi_hbm_awready) begin
        writes_open[h.m_axi_hbm_awid].push_back(h.m_axi_hbm_awaddr);
      end
    end
  end

  // True when a write to one of the frame's candidate records is open
  function automatic bit record_write_open(bytes_t frame);
    hd_ref_desc desc = ref_parse(frame, cfg);
    int slots[4] = '{
        2 * desc.bucket1,
        2 * desc.bucket1 + 1,
        2 * desc.bucket2,
        2 * desc.bucket2 + 1
    };
    foreach (writes_open[id]) begin
      foreach (writes_open[id][k]) begin
        foreach (slots[s]) begin
          if (writes_open[id][k][39:7] == 33'(slot_addr(slots[s]) >> 7)) return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  task automatic run();
    hd_ref_pkt flows[16];
    int rejoins = 0;
    h.reset_dut();
    ref_start(10);

    // Memory answers take 2 to 3 us, so write-backs queue behind each other
    // while the same flows come back
    h.hbm_min_ns = 2000;
    h.hbm_max_ns = 3000;
    for (int f = 0; f < 16; f++) begin
      flows[f] = new();
      flows[f].ipv6 = f[0];
      flows[f].src = {96'h2001_0DB8_0000_0000_0000_0020, 32'(f)};
      flows[f].dst = {96'h2001_0DB8_0000_0000_0000_0021, 32'h1};
      if (!f[0]) flows[f].src = 128'(32'h0A20_0000 + f);
      if (!f[0]) flows[f].dst = 128'(32'h0A21_0001);
      flows[f].sport = 16'(3000 + f);
      flows[f].dport = 16'd3001;
    end
    for (int n = 0; n < FRAMES; n++) begin
      int f = $urandom_range(0, 15);
      hd_ref_pkt pkt = $urandom_range(0, 1) ? flows[f].reply() : flows[f].clone();
      pkt.payload = ref_filler($urandom_range(10, 300));
      if (n % 23 == 0) pkt.payload = {pkt.payload, automaton.patterns[0]};
      put(pkt.build());
      wait_rx();
      if (record_write_open(pkt.build())) rejoins++;
      h.wait_cycles($urandom_range(0, MAX_GAP));
    end
    sb.note($sformatf("%0d of %0d frames met an open record write", rejoins, FRAMES));
    if (rejoins < MIN_REJOINS) begin
      sb.error($sformatf("%0d frames met an open record write, %0d needed", rejoins, MIN_REJOINS));
    end

    settle(3000);
    ref_check();
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
