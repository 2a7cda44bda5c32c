// =============================================================================
// tb_mem_reset.sv: top of the mem_reset test
// =============================================================================

module tb_mem_reset;
  tb_mem_env #(
      .TEST(tb_mem_pkg::TEST_RESET),
      .SEED(947)
  ) u_env ();
endmodule
