// =============================================================================
// engine_syn_data_test.sv: engine unit test, syn data scenario
// =============================================================================

module engine_syn_data_test;
  hd_engine_tb #(.TEST("syn_data")) tb ();
endmodule
