// =============================================================================
// engine_reload_test.sv: engine unit test, reload scenario
// =============================================================================

module engine_reload_test;
  hd_engine_tb #(.TEST("reload")) tb ();
endmodule
