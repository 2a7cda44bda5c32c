// =============================================================================
// tb_seg_attack.sv: segment store test, attack flows of use case 3
// =============================================================================

module tb_seg_attack;
  seg_tb #(
      .TEST        ("seg_attack"),
      .MODE        (11),
      .FLOWS       (24),
      .ENGINES_USED(6),
      .STREAM      (3000)
  ) u_tb ();
endmodule
