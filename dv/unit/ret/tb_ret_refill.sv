// =============================================================================
// tb_ret_refill.sv: appends waiting for pools refilled from scattered frees
// =============================================================================

module tb_ret_refill;
  ret_tb #(
      .TEST        ("ret_refill"),
      .ENGINE_COUNT(20),
      .CELLS       (400),
      .PAGE_BITS   (14),
      .LIMIT       (16384),
      .WINDOW      (255),
      .MEM_LATENCY (40),
      .BURST       (1'b1)
  ) u_tb ();
endmodule
