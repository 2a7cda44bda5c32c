// =============================================================================
// tb_parse_disabled_drop.sv: parser test, block disabled with DISABLED_DROP
// =============================================================================

module tb_parse_disabled_drop;
  parse_tb #(
      .CASES        ("dv/tests/cases/parse_main"),
      .TEST         ("parse_disabled_drop"),
      .FULL_RATE    (1'b0),
      .ENABLE       (1'b0),
      .DISABLED_DROP(1'b1),
      .ERR_DROP     (0)
  ) u_tb ();
endmodule
