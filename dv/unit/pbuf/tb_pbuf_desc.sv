// =============================================================================
// tb_pbuf_desc.sv: frame store test, descriptor writes and reads on both sides
// =============================================================================

module tb_pbuf_desc;
  pbuf_tb #(
      .TEST     ("pbuf_desc"),
      .MODE     (3),
      .FRAMES   (0),
      .STALL_PCT(0)
  ) u_tb ();
endmodule
