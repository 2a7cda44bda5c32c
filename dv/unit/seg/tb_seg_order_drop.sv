// =============================================================================
// tb_seg_order_drop.sv: segment store test, a dropped frame delivered after the kept frame below it
// =============================================================================

module tb_seg_order_drop;
  seg_tb #(
      .TEST ("seg_order_drop"),
      .MODE (16),
      .FLOWS(8)
  ) u_tb ();
endmodule
