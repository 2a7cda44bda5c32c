// =============================================================================
// engine_ret_syn_test.sv: engine unit test, ret syn scenario
// =============================================================================

module engine_ret_syn_test;
  hd_engine_tb #(.TEST("ret_syn")) tb ();
endmodule
