// =============================================================================
// ftab_clear_reduced.sv: flow table test top, clear at layout sizes
// =============================================================================

module ftab_clear_reduced;
  ftab_tb #(
      .TEST          ("clear"),
      .HALF_SET_BITS (7),
      .FP_BUCKET_BITS(16),
      .SUFFIX        ("_reduced")
  ) tb ();
endmodule
