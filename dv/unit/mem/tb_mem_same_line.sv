// =============================================================================
// tb_mem_same_line.sv: top of the mem_same_line test
// =============================================================================

module tb_mem_same_line;
  tb_mem_env #(
      .TEST(tb_mem_pkg::TEST_SAME_LINE),
      .SEED(950)
  ) u_env ();
endmodule
