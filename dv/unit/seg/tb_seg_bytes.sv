// =============================================================================
// tb_seg_bytes.sv: segment store test, one flow held past 1 MB
// =============================================================================

module tb_seg_bytes;
  seg_tb #(
      .TEST        ("seg_bytes"),
      .MODE        (2),
      .FLOWS       (1),
      .STREAM      (1200000),
      .CHUNK_BITS  (14),
      .ENGINES_USED(1),
      .MAX_CYCLES  (20000000)
  ) u_tb ();
endmodule
