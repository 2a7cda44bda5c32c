// =============================================================================
// tb_seg_task_hold.sv: segment store test, eviction task held while stalled
// =============================================================================

module tb_seg_task_hold;
  seg_tb #(
      .TEST        ("seg_task_hold"),
      .MODE        (22),
      .CHUNK_BITS  (12),
      .WATERMARK   (0),
      .ENGINES_USED(4)
  ) u_tb ();
endmodule
