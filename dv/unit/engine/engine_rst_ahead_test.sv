// =============================================================================
// engine_rst_ahead_test.sv: engine unit test, rst ahead scenario
// =============================================================================

module engine_rst_ahead_test;
  hd_engine_tb #(.TEST("rst_ahead")) tb ();
endmodule
