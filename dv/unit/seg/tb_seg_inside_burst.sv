// =============================================================================
// tb_seg_inside_burst.sv: segment store test, copies inside runs on 20 engines
// =============================================================================

module tb_seg_inside_burst;
  seg_tb #(
      .TEST        ("seg_inside_burst"),
      .MODE        (14),
      .BURST       (1'b1),
      .ENGINES_USED(20),
      .FLOWS       (130)
  ) u_tb ();
endmodule
