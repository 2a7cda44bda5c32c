// =============================================================================
// tb_bind_readback.sv: binder test top, bind_readback
// =============================================================================

module tb_bind_readback;
  hd_bind_env #(
      .TEST("bind_readback"),
      .SEED(34)
  ) u_env ();
endmodule
