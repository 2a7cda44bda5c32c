// =============================================================================
// tb_seg_evict12.sv: segment store test, twelve evictions at once
// =============================================================================

module tb_seg_evict12;
  seg_tb #(
      .TEST         ("seg_evict12"),
      .MODE         (0),
      .ORDER        (1),
      .FLOWS        (80),
      .STREAM       (6000),
      .CHUNK_BITS   (12),
      .WATERMARK    (3800),
      .ENGINES_USED (20),
      .STRESS       (1),
      .MIN_EVICTIONS(12)
  ) u_tb ();
endmodule
