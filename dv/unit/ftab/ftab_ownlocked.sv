// =============================================================================
// ftab_ownlocked.sv: flow table test top, ownlocked
// =============================================================================

module ftab_ownlocked;
  ftab_tb #(.TEST("ownlocked")) tb ();
endmodule
