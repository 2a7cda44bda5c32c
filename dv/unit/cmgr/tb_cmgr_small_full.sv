// =============================================================================
// tb_cmgr_small_full.sv: context manager test top, cmgr_full at 20 x 2
// =============================================================================

module tb_cmgr_small_full;
  hd_cmgr_env #(
      .TEST        ("cmgr_full"),
      .NAME        ("cmgr_small_full"),
      .SEED        (15),
      .ENGINE_COUNT(20),
      .CELL_COUNT  (2)
  ) u_env ();
endmodule
