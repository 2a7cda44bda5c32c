// =============================================================================
// tb_parse_mask.sv: parser test, partial field mask and other class actions
// =============================================================================

module tb_parse_mask;
  parse_tb #(
      .CASES    ("dv/tests/cases/parse_mask"),
      .TEST     ("parse_mask"),
      .FULL_RATE(1'b0)
  ) u_tb ();
endmodule
