// =============================================================================
// ftab_clearpaused.sv: flow table test top, clearpaused
// =============================================================================

module ftab_clearpaused;
  ftab_tb #(.TEST("clearpaused")) tb ();
endmodule
