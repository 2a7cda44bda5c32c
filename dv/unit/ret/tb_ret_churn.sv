// =============================================================================
// tb_ret_churn.sv: spans opened and emptied at the minimum frame size
// =============================================================================

module tb_ret_churn;
  ret_tb #(
      .TEST        ("ret_churn"),
      .ENGINE_COUNT(20),
      .CELLS       (50),
      .PAGE_BITS   (12),
      .LIMIT       (4096),
      .WINDOW      (255),
      .REQUESTS    (6),
      .MEM_LATENCY (40),
      .BURST       (1'b1)
  ) u_tb ();
endmodule
