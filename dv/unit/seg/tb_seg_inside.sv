// =============================================================================
// tb_seg_inside.sv: segment store test, held copies inside a run of two frames
// =============================================================================

module tb_seg_inside;
  seg_tb #(
      .TEST ("seg_inside"),
      .MODE (13),
      .FLOWS(24)
  ) u_tb ();
endmodule
