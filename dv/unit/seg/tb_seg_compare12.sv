// =============================================================================
// tb_seg_compare12.sv: segment store test, twelve flows comparing at once
// =============================================================================

module tb_seg_compare12;
  seg_tb #(
      .TEST        ("seg_compare12"),
      .MODE        (6),
      .FLOWS       (12),
      .ENGINES_USED(12),
      .HELD_FRAMES (8),
      .MIN_COMPARES(12)
  ) u_tb ();
endmodule
