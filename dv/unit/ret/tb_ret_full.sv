// =============================================================================
// tb_ret_full.sv: page exhaustion answered FULL
// =============================================================================

module tb_ret_full;
  ret_tb #(
      .TEST       ("ret_full"),
      .LIMIT      (64),
      .WINDOW     (40),
      .ACK_PCT    (3),
      .COMPARE_PCT(10),
      .RELEASE_PCT(1),
      .MAX_LENGTH (6000),
      .REQUESTS   (200)
  ) u_tb ();
endmodule
