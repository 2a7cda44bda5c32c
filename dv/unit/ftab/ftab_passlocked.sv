// =============================================================================
// ftab_passlocked.sv: flow table test top, passlocked
// =============================================================================

module ftab_passlocked;
  ftab_tb #(.TEST("passlocked")) tb ();
endmodule
