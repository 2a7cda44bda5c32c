// =============================================================================
// engine_ret_window_test.sv: engine unit test, ret window scenario
// =============================================================================

module engine_ret_window_test;
  hd_engine_tb #(.TEST("ret_window")) tb ();
endmodule
