// =============================================================================
// engine_wrap_test.sv: engine unit test, wrap scenario
// =============================================================================

module engine_wrap_test;
  hd_engine_tb #(.TEST("wrap")) tb ();
endmodule
