// =============================================================================
// tb_host_segment.sv: host test top, host_segment
// =============================================================================

module tb_host_segment;
  hd_host_env #(
      .TEST("host_segment"),
      .SEED(57)
  ) u_env ();
endmodule
