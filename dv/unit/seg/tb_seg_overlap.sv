// =============================================================================
// tb_seg_overlap.sv: segment store test, overlapping held segments, joins and unchecked overlaps
// =============================================================================

module tb_seg_overlap;
  seg_tb #(
      .TEST  ("seg_overlap"),
      .MODE  (5),
      .FLOWS (4),
      .STREAM(12000)
  ) u_tb ();
endmodule
