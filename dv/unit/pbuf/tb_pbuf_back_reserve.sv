// =============================================================================
// tb_pbuf_back_reserve.sv: frame store test, reservation below the reserve
// =============================================================================

module tb_pbuf_back_reserve;
  pbuf_tb #(
      .TEST       ("pbuf_back_reserve"),
      .MODE       (5),
      .FRAMES     (1500),
      .STALL_PCT  (10),
      .BACK_FRAMES(300)
  ) u_tb ();
endmodule
