// =============================================================================
// tb_mem_forward.sv: top of the mem_forward test
// =============================================================================

module tb_mem_forward;
  tb_mem_env #(
      .TEST(tb_mem_pkg::TEST_FORWARD),
      .SEED(937)
  ) u_env ();
endmodule
