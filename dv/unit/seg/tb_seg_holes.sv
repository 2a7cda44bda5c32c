// =============================================================================
// tb_seg_holes.sv: segment store test, ninth hole refused, then filled in order
// =============================================================================

module tb_seg_holes;
  seg_tb #(
      .TEST  ("seg_holes"),
      .MODE  (1),
      .FLOWS (4),
      .STREAM(20000)
  ) u_tb ();
endmodule
