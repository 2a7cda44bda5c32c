// =============================================================================
// engine_parked_drop_test.sv: engine unit test, parked drop scenario
// =============================================================================

module engine_parked_drop_test;
  hd_engine_tb #(.TEST("parked_drop")) tb ();
endmodule
