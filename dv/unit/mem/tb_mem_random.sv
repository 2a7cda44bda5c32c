// =============================================================================
// tb_mem_random.sv: top of the mem_random test
// =============================================================================

module tb_mem_random;
  tb_mem_env #(
      .TEST(tb_mem_pkg::TEST_RANDOM),
      .SEED(596)
  ) u_env ();
endmodule
