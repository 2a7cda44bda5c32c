// =============================================================================
// tb_egress_strip.sv: egress test, stripped TCP frames among random ones
// =============================================================================

module tb_egress_strip;
  egress_tb #(
      .TEST     ("egress_strip"),
      .FRAMES   (2000),
      .FULL_RATE(1'b0),
      .SHORT_PCT(30),
      .DROP_PCT (15),
      .LATENCY  (3),
      .STRIP_PCT(50)
  ) u_tb ();
endmodule
