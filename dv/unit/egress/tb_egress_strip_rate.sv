// =============================================================================
// tb_egress_strip_rate.sv: egress test, minimum-size frames all stripped
// =============================================================================

module tb_egress_strip_rate;
  egress_tb #(
      .TEST     ("egress_strip_rate"),
      .FRAMES   (1500),
      .FULL_RATE(1'b1),
      .SHORT_PCT(0),
      .DROP_PCT (0),
      .LATENCY  (3),
      .STRIP_PCT(100),
      .MINIMAL  (1'b1)
  ) u_tb ();
endmodule
