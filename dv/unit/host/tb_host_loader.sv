// =============================================================================
// tb_host_loader.sv: host test top, host_loader
// =============================================================================

module tb_host_loader;
  hd_host_env #(
      .TEST("host_loader"),
      .SEED(54)
  ) u_env ();
endmodule
