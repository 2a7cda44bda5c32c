// =============================================================================
// ftab_insdel.sv: flow table test top, insdel
// =============================================================================

module ftab_insdel;
  ftab_tb #(.TEST("insdel")) tb ();
endmodule
