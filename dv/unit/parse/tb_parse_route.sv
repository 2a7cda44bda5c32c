// =============================================================================
// tb_parse_route.sv: parser test, IPv6 routing headers with segments left
// =============================================================================

module tb_parse_route;
  parse_tb #(
      .CASES    ("dv/tests/cases/parse_route"),
      .TEST     ("parse_route"),
      .FULL_RATE(1'b1)
  ) u_tb ();
endmodule
