// =============================================================================
// ftab_halfage.sv: flow table test top, half-open aging
// =============================================================================

`define FTAB_HALFAGE

module ftab_halfage;
  ftab_tb #(.TEST("halfage")) tb ();
endmodule
