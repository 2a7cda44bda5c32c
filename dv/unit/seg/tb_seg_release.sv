// =============================================================================
// tb_seg_release.sv: segment store test, release by holder
// =============================================================================

module tb_seg_release;
  seg_tb #(
      .TEST ("seg_release"),
      .MODE (9),
      .FLOWS(8)
  ) u_tb ();
endmodule
