// =============================================================================
// tb_egress_rate.sv: egress test, 64-byte frames back to back at full rate
// =============================================================================

module tb_egress_rate;
  egress_tb #(
      .TEST     ("egress_rate"),
      .FRAMES   (3000),
      .FULL_RATE(1'b1),
      .SHORT_PCT(100),
      .DROP_PCT (0),
      .LATENCY  (3)
  ) u_tb ();
endmodule
