// =============================================================================
// tb_egress_mixed_rate.sv: egress test, mixed frame sizes at full rate
// =============================================================================

module tb_egress_mixed_rate;
  egress_tb #(
      .TEST     ("egress_mixed_rate"),
      .FRAMES   (600),
      .FULL_RATE(1'b1),
      .SHORT_PCT(30),
      .DROP_PCT (10),
      .LATENCY  (3)
  ) u_tb ();
endmodule
