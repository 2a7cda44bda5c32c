// =============================================================================
// tb_mem_line_order.sv: top of the mem_line_order test
// =============================================================================

module tb_mem_line_order;
  tb_mem_env #(
      .TEST(tb_mem_pkg::TEST_LINE_ORDER),
      .SEED(823)
  ) u_env ();
endmodule
