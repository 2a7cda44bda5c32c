// =============================================================================
// tb_ret_random.sv: appends, acknowledgements, comparisons and releases
// =============================================================================

module tb_ret_random;
  ret_tb #(
      .TEST("ret_random"),
      .REQUESTS(300),
      .AGE_PCT(3)
  ) u_tb ();
endmodule
