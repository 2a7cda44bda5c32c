// =============================================================================
// tb_seg_slot_note.sv: segment store test, victims whose holds had no slot
// =============================================================================

module tb_seg_slot_note;
  seg_tb #(
      .TEST        ("seg_slot_note"),
      .MODE        (23),
      .CHUNK_BITS  (12),
      .WATERMARK   (0),
      .ENGINES_USED(4)
  ) u_tb ();
endmodule
