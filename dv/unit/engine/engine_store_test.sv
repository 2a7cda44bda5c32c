// =============================================================================
// engine_store_test.sv: engine unit test, segment store scenario
// =============================================================================

module engine_store_test;
  hd_engine_tb #(.TEST("store")) tb ();
endmodule
