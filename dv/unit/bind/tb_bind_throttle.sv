// =============================================================================
// tb_bind_throttle.sv: binder test top, bind_throttle
// =============================================================================

module tb_bind_throttle;
  hd_bind_env #(
      .TEST("bind_throttle"),
      .SEED(33)
  ) u_env ();
endmodule
