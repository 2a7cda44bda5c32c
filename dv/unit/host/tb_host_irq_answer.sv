// =============================================================================
// tb_host_irq_answer.sv: host test top, host_irq_answer
// =============================================================================

module tb_host_irq_answer;
  hd_host_env #(
      .TEST("host_irq_answer"),
      .SEED(59)
  ) u_env ();
endmodule
