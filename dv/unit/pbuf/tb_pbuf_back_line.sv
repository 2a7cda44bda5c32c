// =============================================================================
// tb_pbuf_back_line.sv: frame store test, read-back beside line-rate ingress
// =============================================================================

module tb_pbuf_back_line;
  pbuf_tb #(
      .TEST       ("pbuf_back_line"),
      .MODE       (4),
      .FRAMES     (5000),
      .STALL_PCT  (0),
      .RELEASE_GAP(16),
      .BACK_FRAMES(1200),
      .MAX_CYCLES (600000)
  ) u_tb ();
endmodule
