// =============================================================================
// tb_cmgr_udp.sv: context manager test top, cmgr_udp
// =============================================================================

module tb_cmgr_udp;
  hd_cmgr_env #(
      .TEST("cmgr_udp"),
      .SEED(20)
  ) u_env ();
endmodule
