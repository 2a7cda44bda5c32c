// =============================================================================
// tb_seg_compare1.sv: segment store test, in-order segment over one held frame
// =============================================================================

module tb_seg_compare1;
  seg_tb #(
      .TEST        ("seg_compare1"),
      .MODE        (6),
      .FLOWS       (4),
      .ENGINES_USED(4),
      .HELD_FRAMES (1),
      .MIN_COMPARES(0)
  ) u_tb ();
endmodule
