// =============================================================================
// hd_tb_limits.sv: harness parameters of a test in a suite
// =============================================================================

`timescale 1ns / 1ps

// Holds the parameters that the test gives its harness when it runs alone
module hd_tb_limits #(
    parameter int     TABLE_BUCKET_BITS = 0,
    parameter longint MAX_CYCLES        = 2000000,
    parameter bit     LOOPBACK          = 1'b0,
    parameter string  TEST_NAME         = ""
);
endmodule
