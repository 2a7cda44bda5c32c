// =============================================================================
// tb_seg_burst.sv: segment store test, unpaced burst of holds from every engine
// =============================================================================

module tb_seg_burst;
  seg_tb #(
      .TEST        ("seg_burst"),
      .MODE        (0),
      .ORDER       (1),
      .FLOWS       (40),
      .STREAM      (12000),
      .CHUNK_BITS  (13),
      .WATERMARK   (0),
      .ENGINES_USED(20),
      .BURST       (1)
  ) u_tb ();
endmodule
