// =============================================================================
// engine_ret_rate_test.sv: engine unit test, ret rate scenario
// =============================================================================

module engine_ret_rate_test;
  hd_engine_tb #(.TEST("ret_rate")) tb ();
endmodule
