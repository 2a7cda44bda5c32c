// =============================================================================
// tb_egress_random.sv: egress test, random sources, store and output backpressure
// =============================================================================

module tb_egress_random;
  egress_tb #(
      .TEST     ("egress_random"),
      .FRAMES   (3000),
      .FULL_RATE(1'b0),
      .SHORT_PCT(30),
      .DROP_PCT (25),
      .LATENCY  (3)
  ) u_tb ();
endmodule
