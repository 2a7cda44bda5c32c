// =============================================================================
// tb_seg_victim_read.sv: segment store test, victim read back by its flow
// =============================================================================

module tb_seg_victim_read;
  seg_tb #(
      .TEST        ("seg_victim_read"),
      .MODE        (21),
      .CHUNK_BITS  (12),
      .WATERMARK   (0),
      .ENGINES_USED(4)
  ) u_tb ();
endmodule
