// =============================================================================
// engine_release_job_test.sv: engine unit test, write-back jobs
// =============================================================================

module engine_release_job_test;
  hd_engine_tb #(.TEST("release_job")) tb ();
endmodule
