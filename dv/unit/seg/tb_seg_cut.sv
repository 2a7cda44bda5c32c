// =============================================================================
// tb_seg_cut.sv: segment store test, region cut below the chunks in use
// =============================================================================

module tb_seg_cut;
  seg_tb #(
      .TEST        ("seg_cut"),
      .MODE        (12),
      .FLOWS       (64),
      .CHUNK_BITS  (12),
      .REGION      (4096),
      .REGION_CUT  (256),
      .WATERMARK   (0),
      .ENGINES_USED(8),
      .STRESS      (1)
  ) u_tb ();
endmodule
