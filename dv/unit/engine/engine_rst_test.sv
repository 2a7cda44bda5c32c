// =============================================================================
// engine_rst_test.sv: engine unit test, rst scenario
// =============================================================================

module engine_rst_test;
  hd_engine_tb #(.TEST("rst")) tb ();
endmodule
