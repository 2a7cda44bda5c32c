// =============================================================================
// tb_ret_append.sv: appends alone, page crossings and no HBM read
// =============================================================================

module tb_ret_append;
  ret_tb #(
      .TEST("ret_append"),
      .ACK_PCT(0),
      .COMPARE_PCT(0),
      .RELEASE_PCT(0),
      .WINDOW(255),
      .REQUESTS(150),
      .MAX_LENGTH(9000)
  ) u_tb ();
endmodule
