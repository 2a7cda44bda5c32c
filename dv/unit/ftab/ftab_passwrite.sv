// =============================================================================
// ftab_passwrite.sv: flow table test top, passwrite
// =============================================================================

module ftab_passwrite;
  ftab_tb #(.TEST("passwrite")) tb ();
endmodule
