// =============================================================================
// engine_ret_undo_test.sv: engine unit test, give-back after a conflict
// =============================================================================

module engine_ret_undo_test;
  hd_engine_tb #(.TEST("ret_undo")) tb ();
endmodule
