// =============================================================================
// engine_ret_hold_test.sv: engine unit test, ret hold scenario
// =============================================================================

module engine_ret_hold_test;
  hd_engine_tb #(.TEST("ret_hold")) tb ();
endmodule
