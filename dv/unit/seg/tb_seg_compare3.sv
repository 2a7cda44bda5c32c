// =============================================================================
// tb_seg_compare3.sv: segment store test, in-order segment over three held frames
// =============================================================================

module tb_seg_compare3;
  seg_tb #(
      .TEST        ("seg_compare3"),
      .MODE        (6),
      .FLOWS       (6),
      .ENGINES_USED(6),
      .HELD_FRAMES (3),
      .MIN_COMPARES(0)
  ) u_tb ();
endmodule
