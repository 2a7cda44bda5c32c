// =============================================================================
// tb_seg_region.sv: segment store test, region register below the chunks built
// =============================================================================

module tb_seg_region;
  seg_tb #(
      .TEST         ("seg_region"),
      .MODE         (0),
      .ORDER        (1),
      .FLOWS        (32),
      .STREAM       (10000),
      .CHUNK_BITS   (12),
      .REGION       (1024),
      .WATERMARK    (400),
      .ENGINES_USED (12),
      .STRESS       (1),
      .MIN_EVICTIONS(1)
  ) u_tb ();
endmodule
