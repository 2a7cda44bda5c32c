// =============================================================================
// engine_expiry_rejoin_test.sv: engine unit test, frames around a teardown
// =============================================================================

module engine_expiry_rejoin_test;
  hd_engine_tb #(.TEST("expiry_rejoin")) tb ();
endmodule
