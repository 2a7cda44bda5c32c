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
// With +suite_test=<test> the run holds that test alone, so one build of
// the suite can serve every test of its list, one run each.
module tb_top_suite;
  hd_tb_harness h ();

  // Tests
  `define HD_SUITE_TEST(NAME, SEED) tb_``NAME u_``NAME ();
  `include "hd_suite_tests.svh"
  `undef HD_SUITE_TEST

  // Wall clock of each test start, for the run's report
  string times_file = "";

  // Test chosen at run time, or every test of the list
  string chosen = "";
  int    started = 0;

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
    void'($value$plusargs("suite_test=%s", chosen));
    `define HD_SUITE_TEST(NAME, SEED) \
      if (chosen == "" || chosen == `"NAME`") begin \
        started++; \
        start(`"NAME`", u_``NAME.limits.MAX_CYCLES, u_``NAME.limits.TABLE_BUCKET_BITS, \
              u_``NAME.limits.LOOPBACK, u_``NAME.limits.TEST_NAME); \
        process::self().srandom(SEED); \
        u_``NAME.run(); \
        u_``NAME.model = null; \
        u_``NAME.sb = null; \
        u_``NAME.automaton = null; \
      end
    `include "hd_suite_tests.svh"
    `undef HD_SUITE_TEST
    if (started == 0) begin
      $display("RESULT: FAIL %s is not in this suite", chosen);
      $finish;
    end
    stamp("end");
    $display("SUITE: end at cycle %0d", h.cycles);
    $finish;
  end
endmodule
