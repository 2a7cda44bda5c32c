// =============================================================================
// tb_seg_inside_run.sv: segment store test, copies inside longer runs
// =============================================================================

module tb_seg_inside_run;
  seg_tb #(
      .TEST ("seg_inside_run"),
      .MODE (14),
      .FLOWS(39)
  ) u_tb ();
endmodule
