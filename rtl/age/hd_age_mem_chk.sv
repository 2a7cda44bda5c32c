// =============================================================================
// hd_age_mem_chk.sv: timer port write order assertions
// =============================================================================

module hd_age_mem_chk (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic arm_load,
    input logic key_phase
);

  // Block writes since the last clear that still wait for their timer field
  logic block_sent;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      block_sent <= 1'b0;
    end else if (arm_load) begin
      block_sent <= !key_phase;
    end
  end

  a_arm_pair :
  assert property (@(posedge clk) disable iff (!rst_n) arm_load && key_phase |-> block_sent)
  else $error("timer field written without its block write");

endmodule

bind hd_age_mem hd_age_mem_chk u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .arm_load (load && grant[SRC_ARM]),
    .key_phase(key_phase)
);
