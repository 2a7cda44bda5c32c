// =============================================================================
// tb_cmgr_small_udp.sv: context manager test top, cmgr_udp at 20 x 2
// =============================================================================

module tb_cmgr_small_udp;
  hd_cmgr_env #(
      .TEST        ("cmgr_udp"),
      .NAME        ("cmgr_small_udp"),
      .SEED        (20),
      .ENGINE_COUNT(20),
      .CELL_COUNT  (2)
  ) u_env ();
endmodule
