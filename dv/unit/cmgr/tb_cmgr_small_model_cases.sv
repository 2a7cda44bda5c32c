// =============================================================================
// tb_cmgr_small_model_cases.sv: context manager test top, cmgr_model_cases at 20 x 2
// =============================================================================

module tb_cmgr_small_model_cases;
  hd_cmgr_env #(
      .TEST        ("cmgr_model_cases"),
      .NAME        ("cmgr_small_model_cases"),
      .SEED        (18),
      .ENGINE_COUNT(20),
      .CELL_COUNT  (2)
  ) u_env ();
endmodule
