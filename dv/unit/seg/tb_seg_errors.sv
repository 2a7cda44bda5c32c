// =============================================================================
// tb_seg_errors.sv: segment store test, HBM read errors turn frames into skipped ranges
// =============================================================================

module tb_seg_errors;
  seg_tb #(
      .TEST     ("seg_errors"),
      .MODE     (0),
      .ORDER    (1),
      .FLOWS    (8),
      .STREAM   (12000),
      .ERROR_PCT(20)
  ) u_tb ();
endmodule
