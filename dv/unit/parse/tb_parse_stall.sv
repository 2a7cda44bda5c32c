// =============================================================================
// tb_parse_stall.sv: parser test, every case under backpressure and gaps
// =============================================================================

module tb_parse_stall;
  parse_tb #(
      .CASES    ("dv/tests/cases/parse_main"),
      .TEST     ("parse_stall"),
      .FULL_RATE(1'b0)
  ) u_tb ();
endmodule
