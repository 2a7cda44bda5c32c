// =============================================================================
// ftab_readfail.sv: flow table test top, readfail
// =============================================================================

module ftab_readfail;
  ftab_tb #(.TEST("readfail")) tb ();
endmodule
