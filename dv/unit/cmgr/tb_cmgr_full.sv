// =============================================================================
// tb_cmgr_full.sv: context manager test top, cmgr_full
// =============================================================================

module tb_cmgr_full;
  hd_cmgr_env #(
      .TEST("cmgr_full"),
      .SEED(15)
  ) u_env ();
endmodule
