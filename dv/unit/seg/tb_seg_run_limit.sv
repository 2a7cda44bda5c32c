// =============================================================================
// tb_seg_run_limit.sv: segment store test, one run of exactly 1 MB
// =============================================================================

module tb_seg_run_limit;
  seg_tb #(
      .TEST        ("seg_run_limit"),
      .MODE        (25),
      .FLOWS       (1),
      .STREAM      (1100000),
      .CHUNK_BITS  (14),
      .ENGINES_USED(1),
      .MAX_CYCLES  (20000000)
  ) u_tb ();
endmodule
