// =============================================================================
// tb_pbuf_back_rate.sv: frame store test, read-back behind full-rate ingress
// =============================================================================

module tb_pbuf_back_rate;
  pbuf_tb #(
      .TEST       ("pbuf_back_rate"),
      .MODE       (1),
      .FRAMES     (8000),
      .STALL_PCT  (0),
      .RELEASE_GAP(16),
      .BACK_FRAMES(200)
  ) u_tb ();
endmodule
