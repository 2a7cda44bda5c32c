// =============================================================================
// tb_cmgr_small_rules.sv: context manager test top, cmgr_rules at 20 x 2
// =============================================================================

module tb_cmgr_small_rules;
  hd_cmgr_env #(
      .TEST        ("cmgr_rules"),
      .NAME        ("cmgr_small_rules"),
      .SEED        (11),
      .ENGINE_COUNT(20),
      .CELL_COUNT  (2)
  ) u_env ();
endmodule
