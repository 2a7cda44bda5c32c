// =============================================================================
// ftab_park_reduced.sv: flow table test top, park at layout sizes
// =============================================================================

module ftab_park_reduced;
  ftab_tb #(
      .TEST          ("park"),
      .HALF_SET_BITS (7),
      .FP_BUCKET_BITS(16),
      .SUFFIX        ("_reduced")
  ) tb ();
endmodule
