// =============================================================================
// ftab_retry_reduced.sv: flow table test top, retry at layout sizes
// =============================================================================

module ftab_retry_reduced;
  ftab_tb #(
      .TEST          ("retry"),
      .HALF_SET_BITS (7),
      .FP_BUCKET_BITS(16),
      .SUFFIX        ("_reduced")
  ) tb ();
endmodule
