// =============================================================================
// tb_ret_reset.sv: reset in mid-traffic, then traffic again
// =============================================================================

module tb_ret_reset;
  ret_tb #(
      .TEST("ret_reset"),
      .REQUESTS(150),
      .AGE_PCT(3),
      .RESET_MID(1'b1)
  ) u_tb ();
endmodule
