// =============================================================================
// tb_mem_backpressure.sv: top of the mem_backpressure test
// =============================================================================

module tb_mem_backpressure;
  tb_mem_env #(
      .TEST(tb_mem_pkg::TEST_BACKPRESSURE),
      .SEED(404)
  ) u_env ();
endmodule
