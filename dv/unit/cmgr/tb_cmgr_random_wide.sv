// =============================================================================
// tb_cmgr_random_wide.sv: context manager test top, cmgr_random_wide
// =============================================================================

module tb_cmgr_random_wide;
  hd_cmgr_env #(
      .TEST("cmgr_random_wide"),
      .SEED(17)
  ) u_env ();
endmodule
