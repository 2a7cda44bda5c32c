// =============================================================================
// tb_ret_undo.sv: give-backs of appends, with lost page-table lines
// =============================================================================

module tb_ret_undo;
  ret_tb #(
      .TEST("ret_undo"),
      .REQUESTS(400),
      .UNDO_PCT(50),
      .LOSE_PCT(15),
      .MAX_LENGTH(6000),
      .WINDOW(32)
  ) u_tb ();
endmodule
