// =============================================================================
// hd_reg_slice_chk.sv: register slice occupancy and handshake checker
// =============================================================================

module hd_reg_slice_chk #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  logic [1:0] occupancy;

  // Entries held: the output register and the skid register
  assign occupancy = 2'(out_valid) + 2'(!in_ready);

  a_flags_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_ready, out_valid}))
  else $error("slice flags are unknown");

  a_skid_behind_output :
  assert property (@(posedge clk) disable iff (!rst_n) !in_ready |-> out_valid)
  else $error("skid entry without an output entry");

  a_occupancy_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> occupancy == $past(
      occupancy + 2'(in_valid && in_ready) - 2'(out_valid && out_ready)
  ))
  else $error("slice lost or made an entry");

  hd_hs_chk #(
      .WIDTH(WIDTH)
  ) u_out_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_valid),
      .ready(out_ready),
      .data (out_data)
  );

endmodule

bind hd_reg_slice hd_reg_slice_chk #(
    .WIDTH(WIDTH)
) u_reg_slice_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
