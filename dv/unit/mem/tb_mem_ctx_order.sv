// =============================================================================
// tb_mem_ctx_order.sv: top of the mem_ctx_order test
// =============================================================================

module tb_mem_ctx_order;
  tb_mem_env #(
      .TEST(tb_mem_pkg::TEST_CTX_ORDER),
      .SEED(796)
  ) u_env ();
endmodule
