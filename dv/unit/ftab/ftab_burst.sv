// =============================================================================
// ftab_burst.sv: flow table test top, own-key inserts and moves at rate
// =============================================================================

module ftab_burst;
  ftab_tb #(.TEST("burst")) tb ();
endmodule
