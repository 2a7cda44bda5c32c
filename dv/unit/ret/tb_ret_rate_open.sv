// =============================================================================
// tb_ret_rate_open.sv: append rate when every append opens a span
// =============================================================================

// Every append is the first of its flow, so it takes a retainer and a page
// and writes a page-table entry besides its data line.
module tb_ret_rate_open;
  ret_tb #(
      .TEST        ("ret_rate_open"),
      .ENGINE_COUNT(20),
      .CELLS       (60),
      .PAGE_BITS   (12),
      .LIMIT       (4096),
      .WINDOW      (255),
      .REQUESTS    (60),
      .MEM_LATENCY (40),
      .BURST       (1'b1)
  ) u_tb ();
endmodule
