// =============================================================================
// tb_cmgr_small_superseded_wb.sv: context manager test top, cmgr_superseded_wb at 20 x 2
// =============================================================================

module tb_cmgr_small_superseded_wb;
  hd_cmgr_env #(
      .TEST        ("cmgr_superseded_wb"),
      .NAME        ("cmgr_small_superseded_wb"),
      .SEED        (14),
      .ENGINE_COUNT(20),
      .CELL_COUNT  (2)
  ) u_env ();
endmodule
