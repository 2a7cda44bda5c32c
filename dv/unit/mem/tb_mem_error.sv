// =============================================================================
// tb_mem_error.sv: top of the mem_error test
// =============================================================================

module tb_mem_error;
  tb_mem_env #(
      .TEST(tb_mem_pkg::TEST_ERROR),
      .SEED(605)
  ) u_env ();
endmodule
