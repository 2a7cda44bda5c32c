// =============================================================================
// tb_cmgr_model_cases.sv: context manager test top, cmgr_model_cases
// =============================================================================

module tb_cmgr_model_cases;
  hd_cmgr_env #(
      .TEST("cmgr_model_cases"),
      .SEED(18)
  ) u_env ();
endmodule
