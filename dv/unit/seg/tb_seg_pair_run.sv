// =============================================================================
// tb_seg_pair_run.sv: segment store test, runs of overlapping held frames
// =============================================================================

module tb_seg_pair_run;
  seg_tb #(
      .TEST      ("seg_pair_run"),
      .MODE      (10),
      .FLOWS     (16)
  ) u_tb ();
endmodule
