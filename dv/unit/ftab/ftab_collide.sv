// =============================================================================
// ftab_collide.sv: flow table test top, collide
// =============================================================================

module ftab_collide;
  ftab_tb #(.TEST("collide")) tb ();
endmodule
