// =============================================================================
// tb_bind_order.sv: binder test top, bind_order
// =============================================================================

module tb_bind_order;
  hd_bind_env #(
      .TEST("bind_order"),
      .SEED(31)
  ) u_env ();
endmodule
