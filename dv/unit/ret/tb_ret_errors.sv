// =============================================================================
// tb_ret_errors.sv: HBM read errors in comparisons
// =============================================================================

module tb_ret_errors;
  ret_tb #(
      .TEST("ret_errors"),
      .REQUESTS(200),
      .ERROR_PCT(30),
      .COMPARE_PCT(40)
  ) u_tb ();
endmodule
