// =============================================================================
// tb_bind_release.sv: binder test top, bind_release
// =============================================================================

module tb_bind_release;
  hd_bind_env #(
      .TEST("bind_release"),
      .SEED(35)
  ) u_env ();
endmodule
