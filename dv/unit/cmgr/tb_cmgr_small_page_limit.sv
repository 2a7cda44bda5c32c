// =============================================================================
// tb_cmgr_small_page_limit.sv: context manager test top, cmgr_page_limit at 20 x 2
// =============================================================================

module tb_cmgr_small_page_limit;
  hd_cmgr_env #(
      .TEST        ("cmgr_page_limit"),
      .NAME        ("cmgr_small_page_limit"),
      .SEED        (19),
      .ENGINE_COUNT(20),
      .CELL_COUNT  (2)
  ) u_env ();
endmodule
