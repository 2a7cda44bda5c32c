// =============================================================================
// ftab_lookup_reduced.sv: flow table test top, lookup at layout sizes
// =============================================================================

module ftab_lookup_reduced;
  ftab_tb #(
      .TEST          ("lookup"),
      .HALF_SET_BITS (7),
      .FP_BUCKET_BITS(16),
      .SUFFIX        ("_reduced")
  ) tb ();
endmodule
