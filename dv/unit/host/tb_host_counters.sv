// =============================================================================
// tb_host_counters.sv: host test top, host_counters
// =============================================================================

module tb_host_counters;
  hd_host_env #(
      .TEST("host_counters"),
      .SEED(52)
  ) u_env ();
endmodule
