// =============================================================================
// tb_cmgr_page_limit.sv: context manager test top, cmgr_page_limit
// =============================================================================

module tb_cmgr_page_limit;
  hd_cmgr_env #(
      .TEST("cmgr_page_limit"),
      .SEED(19)
  ) u_env ();
endmodule
