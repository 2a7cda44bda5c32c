// =============================================================================
// hd_tb_test.svh: harness and start of a top-level test
// =============================================================================

`ifndef HD_TB_TEST_SVH
`define HD_TB_TEST_SVH

// A test run alone instantiates its harness as h and starts its own run().
// In a suite (HD_TOP_SUITE) the name h finds the suite's harness by upward
// name resolution (IEEE 1800-2017 23.8), the test's harness parameters are
// kept in limits for the suite to read, and the suite calls run().
`ifdef HD_TOP_SUITE
`define HD_TOP_HARNESS(PARAMS) hd_tb_limits PARAMS limits ();
`define HD_TOP_RUN
`else
`define HD_TOP_HARNESS(PARAMS) hd_tb_harness PARAMS h ();
`define HD_TOP_RUN initial run();
`endif

`endif
