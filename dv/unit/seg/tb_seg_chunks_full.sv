// =============================================================================
// tb_seg_chunks_full.sv: chunk allocator test at the full table size
// =============================================================================

// The 262,144 chunks of the block give the bitmap 64 groups of 64 words. The
// drains are left out, which would take some two million cycles here.
module tb_seg_chunks_full;

  tb_seg_chunks #(
      .CHUNK_BITS(18),
      .SEED      (78),
      .TEST      ("seg_chunks_full"),
      .DRAINS    (1'b0)
  ) u_tb ();

endmodule
