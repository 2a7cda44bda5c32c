// =============================================================================
// tb_parse_rate.sv: parser test, every case back to back at full rate
// =============================================================================

module tb_parse_rate;
  parse_tb #(
      .CASES    ("dv/tests/cases/parse_main"),
      .TEST     ("parse_rate"),
      .FULL_RATE(1'b1)
  ) u_tb ();
endmodule
