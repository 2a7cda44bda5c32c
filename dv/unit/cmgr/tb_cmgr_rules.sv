// =============================================================================
// tb_cmgr_rules.sv: context manager test top, cmgr_rules
// =============================================================================

module tb_cmgr_rules;
  hd_cmgr_env #(
      .TEST("cmgr_rules"),
      .SEED(11)
  ) u_env ();
endmodule
