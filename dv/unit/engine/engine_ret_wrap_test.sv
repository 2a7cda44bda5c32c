// =============================================================================
// engine_ret_wrap_test.sv: engine unit test, ret wrap scenario
// =============================================================================

module engine_ret_wrap_test;
  hd_engine_tb #(.TEST("ret_wrap")) tb ();
endmodule
