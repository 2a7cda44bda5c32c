// =============================================================================
// ftab_newflows.sv: flow table test top, newflows
// =============================================================================

module ftab_newflows;
  ftab_tb #(
      .TEST("newflows"),
      .BBU (13)
  ) tb ();
endmodule
