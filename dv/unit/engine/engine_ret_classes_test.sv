// =============================================================================
// engine_ret_classes_test.sv: engine unit test, ret classes scenario
// =============================================================================

module engine_ret_classes_test;
  hd_engine_tb #(.TEST("ret_classes")) tb ();
endmodule
