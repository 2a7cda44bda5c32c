// =============================================================================
// tb_mem_poison_lanes.sv: top of the mem_poison_lanes test
// =============================================================================

module tb_mem_poison_lanes;
  tb_mem_env #(
      .TEST(tb_mem_pkg::TEST_POISON_LANES),
      .SEED(611)
  ) u_env ();
endmodule
