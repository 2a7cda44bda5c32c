// =============================================================================
// tb_seg_victim.sv: segment store test, the holder with the most chunks evicted
// =============================================================================

module tb_seg_victim;
  seg_tb #(
      .TEST        ("seg_victim"),
      .MODE        (19),
      .CHUNK_BITS  (12),
      .WATERMARK   (0),
      .ENGINES_USED(4)
  ) u_tb ();
endmodule
