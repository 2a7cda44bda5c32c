// =============================================================================
// tb_seg_order_random.sv: segment store test, random runs of overlapping held
// frames in random arrival order
// =============================================================================

module tb_seg_order_random;
  seg_tb #(
      .TEST        ("seg_order_random"),
      .MODE        (18),
      .ENGINES_USED(8),
      .FLOWS       (32)
  ) u_tb ();
endmodule
