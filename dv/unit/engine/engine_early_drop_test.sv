// =============================================================================
// engine_early_drop_test.sv: engine unit test, early drop scenario
// =============================================================================

module engine_early_drop_test;
  hd_engine_tb #(.TEST("early_drop")) tb ();
endmodule
