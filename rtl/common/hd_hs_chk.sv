// =============================================================================
// hd_hs_chk.sv: valid/ready handshake checker
// =============================================================================

module hd_hs_chk #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] data
);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid))
  else $error("valid is unknown");

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid)
  else $error("valid dropped before ready");

  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(data))
  else $error("data changed while stalled");

endmodule
