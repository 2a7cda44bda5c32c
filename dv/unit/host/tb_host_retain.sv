// =============================================================================
// tb_host_retain.sv: host test top, host_retain
// =============================================================================

module tb_host_retain;
  hd_host_env #(
      .TEST("host_retain"),
      .SEED(58)
  ) u_env ();
endmodule
