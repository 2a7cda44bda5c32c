// =============================================================================
// tb_cmgr_random_dense.sv: context manager test top, cmgr_random_dense
// =============================================================================

module tb_cmgr_random_dense;
  hd_cmgr_env #(
      .TEST("cmgr_random_dense"),
      .SEED(16)
  ) u_env ();
endmodule
