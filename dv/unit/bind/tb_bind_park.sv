// =============================================================================
// tb_bind_park.sv: binder test top, bind_park
// =============================================================================

module tb_bind_park;
  hd_bind_env #(
      .TEST("bind_park"),
      .SEED(36)
  ) u_env ();
endmodule
