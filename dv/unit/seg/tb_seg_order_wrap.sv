// =============================================================================
// tb_seg_order_wrap.sv: segment store test, held frames 2^39 ns apart ordered by arrival
// =============================================================================

module tb_seg_order_wrap;
  seg_tb #(
      .TEST ("seg_order_wrap"),
      .MODE (17),
      .FLOWS(8)
  ) u_tb ();
endmodule
