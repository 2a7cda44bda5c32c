// =============================================================================
// ftab_reread.sv: flow table test top, reread
// =============================================================================

module ftab_reread;
  ftab_tb #(.TEST("reread")) tb ();
endmodule
