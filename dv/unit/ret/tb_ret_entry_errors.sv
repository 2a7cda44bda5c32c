// =============================================================================
// tb_ret_entry_errors.sv: page-table read errors in comparisons
// =============================================================================

module tb_ret_entry_errors;
  ret_tb #(
      .TEST("ret_entry_errors"),
      .REQUESTS(300),
      .ENTRY_PCT(40),
      .COMPARE_PCT(40),
      .MAX_CYCLES(600000)
  ) u_tb ();
endmodule
