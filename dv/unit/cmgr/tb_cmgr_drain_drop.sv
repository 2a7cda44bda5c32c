// =============================================================================
// tb_cmgr_drain_drop.sv: context manager test top, cmgr_drain_drop
// =============================================================================

module tb_cmgr_drain_drop;
  hd_cmgr_env #(
      .TEST("cmgr_drain_drop"),
      .SEED(21)
  ) u_env ();
endmodule
