// =============================================================================
// engine_window_test.sv: engine unit test, window scenario
// =============================================================================

module engine_window_test;
  hd_engine_tb #(.TEST("window")) tb ();
endmodule
