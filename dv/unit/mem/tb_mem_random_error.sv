// =============================================================================
// tb_mem_random_error.sv: top of the mem_random_error test
// =============================================================================

module tb_mem_random_error;
  tb_mem_env #(
      .TEST(tb_mem_pkg::TEST_RANDOM_ERROR),
      .SEED(418)
  ) u_env ();
endmodule
