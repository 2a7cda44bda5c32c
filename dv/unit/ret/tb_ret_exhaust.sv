// =============================================================================
// tb_ret_exhaust.sv: last free pages taken exactly
// =============================================================================

module tb_ret_exhaust;
  ret_tb #(
      .TEST     ("ret_exhaust"),
      .PAGE_BITS(20),
      .LIMIT    (64),
      .WINDOW   (40),
      .FREED    (4)
  ) u_tb ();
endmodule
