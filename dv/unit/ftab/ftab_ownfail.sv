// =============================================================================
// ftab_ownfail.sv: flow table test top, ownfail
// =============================================================================

module ftab_ownfail;
  ftab_tb #(.TEST("ownfail")) tb ();
endmodule
