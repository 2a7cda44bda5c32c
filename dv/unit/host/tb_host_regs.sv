// =============================================================================
// tb_host_regs.sv: host test top, host_regs
// =============================================================================

module tb_host_regs;
  hd_host_env #(
      .TEST("host_regs"),
      .SEED(51)
  ) u_env ();
endmodule
