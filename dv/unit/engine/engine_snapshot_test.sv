// =============================================================================
// engine_snapshot_test.sv: engine unit test, snapshot scenario
// =============================================================================

module engine_snapshot_test;
  hd_engine_tb #(.TEST("snapshot")) tb ();
endmodule
