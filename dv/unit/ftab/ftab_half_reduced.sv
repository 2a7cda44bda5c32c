// =============================================================================
// ftab_half_reduced.sv: flow table test top, half at layout sizes
// =============================================================================

module ftab_half_reduced;
  ftab_tb #(
      .TEST          ("half"),
      .HALF_SET_BITS (7),
      .FP_BUCKET_BITS(16),
      .SUFFIX        ("_reduced")
  ) tb ();
endmodule
