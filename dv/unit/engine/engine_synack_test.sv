// =============================================================================
// engine_synack_test.sv: engine unit test, synack scenario
// =============================================================================

module engine_synack_test;
  hd_engine_tb #(.TEST("synack")) tb ();
endmodule
