// =============================================================================
// tb_seg_random.sv: segment store test, flows reassembled from segments in random order
// =============================================================================

module tb_seg_random;
  seg_tb #(
      .TEST        ("seg_random"),
      .MODE        (0),
      .ORDER       (0),
      .FLOWS       (8),
      .STREAM      (12000),
      .ENGINES_USED(8)
  ) u_tb ();
endmodule
