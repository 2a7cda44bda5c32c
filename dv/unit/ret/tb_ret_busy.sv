// =============================================================================
// tb_ret_busy.sv: comparisons past sixteen are refused
// =============================================================================

module tb_ret_busy;
  ret_tb #(
      .TEST("ret_busy"),
      .ENGINE_COUNT(20),
      .CELLS(1),
      .MEM_LATENCY(600)
  ) u_tb ();
endmodule
