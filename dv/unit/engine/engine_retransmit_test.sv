// =============================================================================
// engine_retransmit_test.sv: engine unit test, retransmit scenario
// =============================================================================

module engine_retransmit_test;
  hd_engine_tb #(.TEST("retransmit")) tb ();
endmodule
