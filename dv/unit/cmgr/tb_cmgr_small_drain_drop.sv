// =============================================================================
// tb_cmgr_small_drain_drop.sv: context manager test top, cmgr_drain_drop at 20 x 2
// =============================================================================

module tb_cmgr_small_drain_drop;
  hd_cmgr_env #(
      .TEST        ("cmgr_drain_drop"),
      .NAME        ("cmgr_small_drain_drop"),
      .SEED        (21),
      .ENGINE_COUNT(20),
      .CELL_COUNT  (2)
  ) u_env ();
endmodule
