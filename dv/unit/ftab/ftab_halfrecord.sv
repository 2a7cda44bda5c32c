// =============================================================================
// ftab_halfrecord.sv: flow table test top, halfrecord
// =============================================================================

module ftab_halfrecord;
  ftab_tb #(.TEST("halfrecord")) tb ();
endmodule
