// =============================================================================
// tb_seg_table.sv: segment store test, full holder table refuses small holders
// =============================================================================

module tb_seg_table;
  seg_tb #(
      .TEST        ("seg_table"),
      .MODE        (3),
      .FLOWS       (80),
      .STREAM      (1200),
      .HOLDER_BITS (6),
      .ENGINES_USED(20),
      .STRESS      (1)
  ) u_tb ();
endmodule
