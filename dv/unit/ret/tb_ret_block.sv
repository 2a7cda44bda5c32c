// =============================================================================
// tb_ret_block.sv: random traffic at the block's sizes
// =============================================================================

module tb_ret_block;
  ret_tb #(
      .TEST        ("ret_block"),
      .ENGINE_COUNT(20),
      .PAGE_BITS   (20)
  ) u_tb ();
endmodule
