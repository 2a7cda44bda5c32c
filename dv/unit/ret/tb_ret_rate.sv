// =============================================================================
// tb_ret_rate.sv: append rate at the minimum frame size
// =============================================================================

module tb_ret_rate;
  ret_tb #(
      .TEST        ("ret_rate"),
      .ENGINE_COUNT(20),
      .CELLS       (4),
      .WINDOW      (255),
      .REQUESTS    (60),
      .MEM_LATENCY (40),
      .BURST       (1'b1)
  ) u_tb ();
endmodule
