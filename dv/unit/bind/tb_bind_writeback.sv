// =============================================================================
// tb_bind_writeback.sv: binder test top, bind_writeback
// =============================================================================

module tb_bind_writeback;
  hd_bind_env #(
      .TEST("bind_writeback"),
      .SEED(32)
  ) u_env ();
endmodule
