// =============================================================================
// tb_seg_copy_age.sv: segment store test, a frame read back after 32,800 copies
// =============================================================================

module tb_seg_copy_age;
  seg_tb #(
      .TEST        ("seg_copy_age"),
      .MODE        (24),
      .FLOWS       (40),
      .ENGINES_USED(20),
      .MAX_CYCLES  (3000000)
  ) u_tb ();
endmodule
