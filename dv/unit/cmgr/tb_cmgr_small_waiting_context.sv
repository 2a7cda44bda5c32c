// =============================================================================
// tb_cmgr_small_waiting_context.sv: context manager test top, cmgr_waiting_context at 20 x 2
// =============================================================================

module tb_cmgr_small_waiting_context;
  hd_cmgr_env #(
      .TEST        ("cmgr_waiting_context"),
      .NAME        ("cmgr_small_waiting_context"),
      .SEED        (13),
      .ENGINE_COUNT(20),
      .CELL_COUNT  (2)
  ) u_env ();
endmodule
