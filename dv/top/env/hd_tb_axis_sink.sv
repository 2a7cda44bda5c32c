// =============================================================================
// hd_tb_axis_sink.sv: egress stream sink with random backpressure
// =============================================================================

`timescale 1ns / 1ps

module hd_tb_axis_sink (
    input  logic         clk,
    input  logic         rst_n,
    input  int           ready_pct,
    input  logic         tvalid,
    output logic         tready,
    input  logic [511:0] tdata,
    input  logic [ 63:0] tkeep,
    input  logic         tlast,
    input  logic [ 64:0] tuser
);
  import hd_tb_pkg::*;

  hd_frame frames  [$];
  hd_frame partial;

  initial begin
    tready = 1'b0;
  end

  // Model state is updated in place, and port outputs take nonblocking assignments
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    tready <= ($urandom_range(99) < ready_pct);
    if (!rst_n) begin
      partial = null;
    end else if (tvalid && tready) begin
      if (partial == null) begin
        partial        = new();
        partial.ts     = tuser[63:0];
        partial.mirror = tuser[64];
      end
      for (int i = 0; i < STREAM_BYTES; i++) begin
        if (tkeep[i]) begin
          partial.data.push_back(tdata[8*i+:8]);
        end
      end
      if (tlast) begin
        frames.push_back(partial);
        partial = null;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
