// =============================================================================
// engine_synack_repeat_test.sv: engine unit test, synack repeat scenario
// =============================================================================

module engine_synack_repeat_test;
  hd_engine_tb #(.TEST("synack_repeat")) tb ();
endmodule
