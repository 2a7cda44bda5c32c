// =============================================================================
// engine_ret_alert_length_test.sv: engine unit test, ret alert length scenario
// =============================================================================

module engine_ret_alert_length_test;
  hd_engine_tb #(.TEST("ret_alert_length")) tb ();
endmodule
