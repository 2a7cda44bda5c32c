// =============================================================================
// tb_host_limiter.sv: host test top, host_limiter
// =============================================================================

module tb_host_limiter;
  hd_host_env #(
      .TEST("host_limiter"),
      .SEED(56)
  ) u_env ();
endmodule
