// =============================================================================
// tb_cmgr_waiting_context.sv: context manager test top, cmgr_waiting_context
// =============================================================================

module tb_cmgr_waiting_context;
  hd_cmgr_env #(
      .TEST("cmgr_waiting_context"),
      .SEED(13)
  ) u_env ();
endmodule
