// =============================================================================
// ftab_insdel_reduced.sv: flow table test top, insdel at layout sizes
// =============================================================================

module ftab_insdel_reduced;
  ftab_tb #(
      .TEST          ("insdel"),
      .HALF_SET_BITS (7),
      .FP_BUCKET_BITS(16),
      .SUFFIX        ("_reduced")
  ) tb ();
endmodule
