// =============================================================================
// ftab_lookup.sv: flow table test top, lookup
// =============================================================================

module ftab_lookup;
  ftab_tb #(.TEST("lookup")) tb ();
endmodule
