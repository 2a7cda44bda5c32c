// =============================================================================
// tb_mem_share.sv: top of the mem_share test
// =============================================================================

module tb_mem_share;
  tb_mem_env #(
      .TEST(tb_mem_pkg::TEST_SHARE),
      .SEED(396)
  ) u_env ();
endmodule
