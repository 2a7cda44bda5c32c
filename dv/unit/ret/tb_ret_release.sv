// =============================================================================
// tb_ret_release.sv: releases by the engines and by age, with events
// =============================================================================

module tb_ret_release;
  ret_tb #(
      .TEST("ret_release"),
      .REQUESTS(250),
      .RELEASE_PCT(12),
      .AGE_PCT(12)
  ) u_tb ();
endmodule
