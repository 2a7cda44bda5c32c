// =============================================================================
// engine_expiry_scan_test.sv: engine unit test, expiry scan scenario
// =============================================================================

module engine_expiry_scan_test;
  hd_engine_tb #(.TEST("expiry_scan")) tb ();
endmodule
