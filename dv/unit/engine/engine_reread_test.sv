// =============================================================================
// engine_reread_test.sv: engine unit test, reread scenario
// =============================================================================

module engine_reread_test;
  hd_engine_tb #(.TEST("reread")) tb ();
endmodule
