// =============================================================================
// tb_top_reset_access.sv: accesses in the first cycle after reset
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_reset_access;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(400_000)))

  `include "dv/top/tests/hd_ref_test.svh"

  // Offers a register read or write in the cycle in which rst_n falls, with
  // the slave idle before it, so its readies are high up to that edge. The
  // register checker flags an access taken in reset, and the slave must
  // answer a read in the first cycle after the reset.
  task automatic access_at_reset_edge(int rounds);
    bit [31:0] id;
    h.csr_delay_max = 0;
    h.reset_dut(4);
    for (int round = 0; round < rounds; round++) begin
      h.wait_cycles(20);
      @(negedge h.clk);
      h.reset_left = 4;
      @(negedge h.clk);
      if (h.rst_n) sb.error("reset not started");
      if (round % 2 == 0) h.csr_read(CSR_ID, id);
      else h.csr_write(CSR_MIN_TTL, 32'h11);
      while (!(h.model_rst_n && !h.rst_n)) @(negedge h.clk);
      h.csr_read(CSR_ID, id);
      if (id != HD_ID_VALUE) sb.error($sformatf("ID %08x after reset edge access %0d", id, round));
    end
    h.csr_delay_max = 3;
  endtask

  // Offers a register read and a frame in the block's first cycle out of
  // reset; the harness checkers flag either one not accepted at once, and
  // the frame must leave on the bypass path because the block is disabled
  task automatic run();
    bit [31:0] id;
    hd_ref_pkt pkt = new();
    cfg = new();
    sb = new(h.test);
    pkt.src = 128'(32'h0A0D_0001);
    pkt.dst = 128'(32'h0A0D_0002);
    pkt.sport = 16'd1;
    pkt.dport = 16'd2;
    pkt.payload = ref_filler(100);
    access_at_reset_edge(12);

    for (int round = 0; round < 3; round++) begin
      h.reset_dut(4 + round);
      fork
        h.csr_read(CSR_ID, id);
        put(pkt.build());
      join
      if (id != HD_ID_VALUE) sb.error($sformatf("ID %08x after reset %0d", id, round));
      settle(500);
      if (round < 2) begin
        if (h.tx_frames.size() != 1 || h.tx_frames[0].data != pkt.build()) begin
          sb.error($sformatf(
                   "reset %0d: %0d frames left, expected the one sent", round, h.tx_frames.size()));
        end
        h.tx_frames.delete();
        h.rx_frames.delete();
      end
    end

    cfg.enable = 1'b0;
    model = new(cfg, null);
    ref_check(1'b1, 1'b0);
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
