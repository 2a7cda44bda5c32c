// =============================================================================
// tb_host_rings.sv: host test top, host_rings
// =============================================================================

module tb_host_rings;
  hd_host_env #(
      .TEST("host_rings"),
      .SEED(55)
  ) u_env ();
endmodule
