// =============================================================================
// ftab_refuse.sv: flow table test top, refused inserts
// =============================================================================

module ftab_refuse;
  ftab_tb #(.TEST("refuse")) tb ();
endmodule
