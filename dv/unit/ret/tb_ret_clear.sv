// =============================================================================
// tb_ret_clear.sv: table clear between two bursts of traffic
// =============================================================================

module tb_ret_clear;
  ret_tb #(
      .TEST     ("ret_clear"),
      .REQUESTS (120),
      .AGE_PCT  (3),
      .CLEAR_MID(1'b1)
  ) u_tb ();
endmodule
