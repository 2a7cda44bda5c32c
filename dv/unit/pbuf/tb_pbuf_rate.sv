// =============================================================================
// tb_pbuf_rate.sv: frame store test, full-rate ingress
// =============================================================================

module tb_pbuf_rate;
  pbuf_tb #(
      .TEST       ("pbuf_rate"),
      .MODE       (1),
      .FRAMES     (20000),
      .STALL_PCT  (0),
      .RELEASE_GAP(16)
  ) u_tb ();
endmodule
