// =============================================================================
// tb_seg_deficit.sv: segment store test, twelve evictions started for one deficit
// =============================================================================

module tb_seg_deficit;
  seg_tb #(
      .TEST          ("seg_deficit"),
      .MODE          (20),
      .CHUNK_BITS    (12),
      .WATERMARK     (0),
      .ENGINES_USED  (20),
      .FLOWS         (24),
      .DEFICIT_CYCLES(120)
  ) u_tb ();
endmodule
