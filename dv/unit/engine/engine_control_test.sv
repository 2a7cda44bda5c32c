// =============================================================================
// engine_control_test.sv: engine unit test, control scenario
// =============================================================================

module engine_control_test;
  hd_engine_tb #(.TEST("control")) tb ();
endmodule
