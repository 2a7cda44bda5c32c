// =============================================================================
// tb_seg_pair.sv: segment store test, two overlapping held frames
// =============================================================================

module tb_seg_pair;
  seg_tb #(
      .TEST ("seg_pair"),
      .MODE (7),
      .FLOWS(4)
  ) u_tb ();
endmodule
