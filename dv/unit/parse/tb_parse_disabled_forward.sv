// =============================================================================
// tb_parse_disabled_forward.sv: parser test, block disabled, every class dropped
// =============================================================================

module tb_parse_disabled_forward;
  parse_tb #(
      .CASES        ("dv/tests/cases/parse_main"),
      .TEST         ("parse_disabled_forward"),
      .FULL_RATE    (1'b0),
      .ENABLE       (1'b0),
      .DISABLED_DROP(1'b0),
      .ERR_DROP     ('h1FFE)
  ) u_tb ();
endmodule
