// =============================================================================
// tb_seg_watermark.sv: segment store test, small region below the watermark, evictions
// =============================================================================

module tb_seg_watermark;
  seg_tb #(
      .TEST        ("seg_watermark"),
      .MODE        (0),
      .ORDER       (1),
      .FLOWS       (24),
      .STREAM      (8000),
      .CHUNK_BITS  (9),
      .WATERMARK   (200),
      .ENGINES_USED(12),
      .STRESS      (1),
      .MIN_EVICTIONS(1)
  ) u_tb ();
endmodule
