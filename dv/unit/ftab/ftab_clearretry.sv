// =============================================================================
// ftab_clearretry.sv: flow table test top, clearretry
// =============================================================================

module ftab_clearretry;
  ftab_tb #(.TEST("clearretry")) tb ();
endmodule
