// =============================================================================
// tb_pbuf_back_traffic.sv: frame store test, read-back beside random traffic
// =============================================================================

module tb_pbuf_back_traffic;
  pbuf_tb #(
      .TEST       ("pbuf_back_traffic"),
      .MODE       (0),
      .FRAMES     (2500),
      .STALL_PCT  (30),
      .BACK_FRAMES(800),
      .EDGE_PCT   (50)
  ) u_tb ();
endmodule
