// =============================================================================
// tb_cmgr_last_reference.sv: context manager test top, cmgr_last_reference
// =============================================================================

module tb_cmgr_last_reference;
  hd_cmgr_env #(
      .TEST("cmgr_last_reference"),
      .SEED(12)
  ) u_env ();
endmodule
