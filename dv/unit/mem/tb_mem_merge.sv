// =============================================================================
// tb_mem_merge.sv: top of the mem_merge test
// =============================================================================

module tb_mem_merge;
  tb_mem_env #(
      .TEST(tb_mem_pkg::TEST_MERGE),
      .SEED(699)
  ) u_env ();
endmodule
