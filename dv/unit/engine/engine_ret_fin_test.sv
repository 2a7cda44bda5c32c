// =============================================================================
// engine_ret_fin_test.sv: engine unit test, ret fin scenario
// =============================================================================

module engine_ret_fin_test;
  hd_engine_tb #(.TEST("ret_fin")) tb ();
endmodule
