// =============================================================================
// engine_lanes_test.sv: engine unit test, lanes scenario
// =============================================================================

module engine_lanes_test;
  hd_engine_tb #(.TEST("lanes")) tb ();
endmodule
