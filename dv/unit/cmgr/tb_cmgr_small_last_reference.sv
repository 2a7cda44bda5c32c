// =============================================================================
// tb_cmgr_small_last_reference.sv: context manager test top, cmgr_last_reference at 20 x 2
// =============================================================================

module tb_cmgr_small_last_reference;
  hd_cmgr_env #(
      .TEST        ("cmgr_last_reference"),
      .NAME        ("cmgr_small_last_reference"),
      .SEED        (12),
      .ENGINE_COUNT(20),
      .CELL_COUNT  (2)
  ) u_env ();
endmodule
