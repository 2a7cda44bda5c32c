// =============================================================================
// tb_cmgr_small_random_dense.sv: context manager test top, cmgr_random_dense at 20 x 2
// =============================================================================

module tb_cmgr_small_random_dense;
  hd_cmgr_env #(
      .TEST        ("cmgr_random_dense"),
      .NAME        ("cmgr_small_random_dense"),
      .SEED        (16),
      .ENGINE_COUNT(20),
      .CELL_COUNT  (2)
  ) u_env ();
endmodule
