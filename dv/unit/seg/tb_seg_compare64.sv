// =============================================================================
// tb_seg_compare64.sv: segment store test, in-order segment over 64 held frames
// =============================================================================

module tb_seg_compare64;
  seg_tb #(
      .TEST        ("seg_compare64"),
      .MODE        (6),
      .FLOWS       (2),
      .ENGINES_USED(2),
      .HELD_FRAMES (64),
      .MIN_COMPARES(0)
  ) u_tb ();
endmodule
