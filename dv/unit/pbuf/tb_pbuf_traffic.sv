// =============================================================================
// tb_pbuf_traffic.sv: frame store test, random traffic with stalls on every side
// =============================================================================

module tb_pbuf_traffic;
  pbuf_tb #(
      .TEST     ("pbuf_traffic"),
      .MODE     (0),
      .FRAMES   (3000),
      .STALL_PCT(20)
  ) u_tb ();
endmodule
