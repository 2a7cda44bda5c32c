// =============================================================================
// tb_cmgr_small_random_wide.sv: context manager test top, cmgr_random_wide at 20 x 2
// =============================================================================

module tb_cmgr_small_random_wide;
  hd_cmgr_env #(
      .TEST        ("cmgr_random_wide"),
      .NAME        ("cmgr_small_random_wide"),
      .SEED        (17),
      .ENGINE_COUNT(20),
      .CELL_COUNT  (2)
  ) u_env ();
endmodule
