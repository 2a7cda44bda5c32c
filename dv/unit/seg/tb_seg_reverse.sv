// =============================================================================
// tb_seg_reverse.sv: segment store test, flows reassembled from reversed segments
// =============================================================================

module tb_seg_reverse;
  seg_tb #(
      .TEST  ("seg_reverse"),
      .MODE  (0),
      .ORDER (1),
      .FLOWS (8),
      .STREAM(20000)
  ) u_tb ();
endmodule
