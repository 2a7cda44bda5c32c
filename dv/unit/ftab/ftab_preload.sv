// =============================================================================
// ftab_preload.sv: flow table test top, fingerprint preload
// =============================================================================

`define FTAB_PRELOAD
`define HD_TB_PRELOAD_FP dut.u_ftab.u_fp

module ftab_preload;
  ftab_tb #(.TEST("preload")) tb ();
endmodule
