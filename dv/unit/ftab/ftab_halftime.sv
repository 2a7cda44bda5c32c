// =============================================================================
// ftab_halftime.sv: flow table test top, halftime
// =============================================================================

module ftab_halftime;
  ftab_tb #(.TEST("halftime")) tb ();
endmodule
