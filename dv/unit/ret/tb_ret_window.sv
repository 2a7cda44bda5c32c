// =============================================================================
// tb_ret_window.sv: window limit with the acknowledgement point inside a page
// =============================================================================

module tb_ret_window;
  ret_tb #(
      .TEST("ret_window"),
      .WINDOW(12),
      .MAX_LENGTH(2000)
  ) u_tb ();
endmodule
