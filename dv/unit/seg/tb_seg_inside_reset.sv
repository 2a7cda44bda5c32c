// =============================================================================
// tb_seg_inside_reset.sv: segment store test, reset while holds walk their runs
// =============================================================================

module tb_seg_inside_reset;
  seg_tb #(
      .TEST        ("seg_inside_reset"),
      .MODE        (14),
      .WALK_RESET  (1'b1),
      .ENGINES_USED(20),
      .FLOWS       (130),
      .STREAM      (3000)
  ) u_tb ();
endmodule
