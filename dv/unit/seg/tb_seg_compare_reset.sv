// =============================================================================
// tb_seg_compare_reset.sv: segment store test, reset during a comparison
// =============================================================================

module tb_seg_compare_reset;
  seg_tb #(
      .TEST        ("seg_compare_reset"),
      .MODE        (8),
      .FLOWS       (12),
      .ENGINES_USED(12),
      .HELD_FRAMES (16),
      .STREAM      (12000)
  ) u_tb ();
endmodule
