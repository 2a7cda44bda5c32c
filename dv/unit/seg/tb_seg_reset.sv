// =============================================================================
// tb_seg_reset.sv: segment store test, reset with segments held, then new traffic
// =============================================================================

module tb_seg_reset;
  seg_tb #(
      .TEST  ("seg_reset"),
      .MODE  (4),
      .ORDER (2),
      .FLOWS (8),
      .STREAM(30000)
  ) u_tb ();
endmodule
