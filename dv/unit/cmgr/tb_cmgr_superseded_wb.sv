// =============================================================================
// tb_cmgr_superseded_wb.sv: context manager test top, cmgr_superseded_wb
// =============================================================================

module tb_cmgr_superseded_wb;
  hd_cmgr_env #(
      .TEST("cmgr_superseded_wb"),
      .SEED(14)
  ) u_env ();
endmodule
