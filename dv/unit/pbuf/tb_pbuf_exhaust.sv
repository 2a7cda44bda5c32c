// =============================================================================
// tb_pbuf_exhaust.sv: frame store test, store filled until ingress is held
// =============================================================================

module tb_pbuf_exhaust;
  pbuf_tb #(
      .TEST     ("pbuf_exhaust"),
      .MODE     (2),
      .FRAMES   (1500),
      .STALL_PCT(10)
  ) u_tb ();
endmodule
