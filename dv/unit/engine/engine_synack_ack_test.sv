// =============================================================================
// engine_synack_ack_test.sv: engine unit test, synack ack scenario
// =============================================================================

module engine_synack_ack_test;
  hd_engine_tb #(.TEST("synack_ack")) tb ();
endmodule
