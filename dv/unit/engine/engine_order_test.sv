// =============================================================================
// engine_order_test.sv: engine unit test, order scenario
// =============================================================================

module engine_order_test;
  hd_engine_tb #(.TEST("order")) tb ();
endmodule
