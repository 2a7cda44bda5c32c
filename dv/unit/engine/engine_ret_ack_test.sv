// =============================================================================
// engine_ret_ack_test.sv: engine unit test, ret ack scenario
// =============================================================================

module engine_ret_ack_test;
  hd_engine_tb #(.TEST("ret_ack")) tb ();
endmodule
