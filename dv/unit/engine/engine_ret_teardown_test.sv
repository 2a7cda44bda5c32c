// =============================================================================
// engine_ret_teardown_test.sv: engine unit test, ret teardown scenario
// =============================================================================

module engine_ret_teardown_test;
  hd_engine_tb #(.TEST("ret_teardown")) tb ();
endmodule
