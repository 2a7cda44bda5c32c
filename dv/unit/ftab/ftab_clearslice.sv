// =============================================================================
// ftab_clearslice.sv: flow table test top, clearslice
// =============================================================================

module ftab_clearslice;
  ftab_tb #(.TEST("clearslice")) tb ();
endmodule
