// =============================================================================
// tb_top_suite.sv: top-level tests in turn on one harness
// =============================================================================

`timescale 1ns / 1ps

`define HD_TOP_SUITE
`include "dv/top/env/hd_tb_test.svh"

// The list hd_suite_tests.svh is written by the build for each group, one
// line `HD_SUITE_TEST(<test>, <seed>) a test, in the order of the runs.
// Each test runs on the state the previous one left, after a restart of the
// harness and the test's own reset of the block. Its random draws restart
// from its own seed, so they follow the seed and not the tests before it.
module tb_top_suite;
  hd_tb_harness h ();

  // Tests
  `define HD_SUITE_TEST(NAME, SEED) tb_``NAME u_``NAME ();
  `include "hd_suite_tests.svh"
  `undef HD_SUITE_TEST

  // Wall clock of each test start, for the run's report
  string times_file = "";

  task automatic stamp(string name);
    if (times_file != "") begin
      void'($system($sformatf("echo \"%s $(date +%%s.%%N)\" >> %s", name, times_file)));
    end
  endtask

  task automatic start(string name, longint limit, int buckets, bit loopback, string test_name);
    stamp(name);
    h.restart(name, limit, buckets);
    if (loopback || test_name != "") begin
      $display("RESULT: FAIL %s harness parameters that a suite can't give", name);
      $finish;
    end
  endtask

  // Runs
  // A finished test's reference model, scoreboard and automaton are dropped,
  // because no process of the test reads them again, and a group that kept
  // every model grew past 7 GB.
  initial begin
    void'($value$plusargs("suite_times=%s", times_file));
    `define HD_SUITE_TEST(NAME, SEED) \
      start(`"NAME`", u_``NAME.limits.MAX_CYCLES, u_``NAME.limits.TABLE_BUCKET_BITS, \
            u_``NAME.limits.LOOPBACK, u_``NAME.limits.TEST_NAME); \
      process::self().srandom(SEED); \
      u_``NAME.run(); \
      u_``NAME.model = null; \
      u_``NAME.sb = null; \
      u_``NAME.automaton = null;
    `include "hd_suite_tests.svh"
    `undef HD_SUITE_TEST
    stamp("end");
    $display("SUITE: end at cycle %0d", h.cycles);
    $finish;
  end
endmodule
