// =============================================================================
// engine_expiry_wait_test.sv: engine unit test, expiry wait scenario
// =============================================================================

module engine_expiry_wait_test;
  hd_engine_tb #(.TEST("expiry_wait")) tb ();
endmodule
