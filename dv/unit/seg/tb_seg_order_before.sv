// =============================================================================
// tb_seg_order_before.sv: segment store test, a frame dropped at read-back, then the frame before it compared
// =============================================================================

module tb_seg_order_before;
  seg_tb #(
      .TEST ("seg_order_before"),
      .MODE (15),
      .FLOWS(12)
  ) u_tb ();
endmodule
