// =============================================================================
// tb_seg_pair_reset.sv: segment store test, reset while held frames are compared
// =============================================================================

module tb_seg_pair_reset;
  seg_tb #(
      .TEST      ("seg_pair_reset"),
      .MODE      (10),
      .FLOWS     (16),
      .PAIR_RESET(1'b1)
  ) u_tb ();
endmodule
