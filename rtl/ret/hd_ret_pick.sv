// =============================================================================
// hd_ret_pick.sv: round-robin pick that holds a stalled grant
// =============================================================================

// A requester's valid and data must stay until it is granted, so a stalled
// pick keeps its requester; otherwise a new requester could take the port
// while a request is on it.
module hd_ret_pick #(
    parameter  int N       = 4,
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [      N-1:0] request,
    input  logic               ready,
    output logic               valid,
    output logic [INDEX_W-1:0] index,
    output logic [      N-1:0] grant
);

  logic               hold;
  logic [INDEX_W-1:0] hold_index;
  logic               pick_valid;
  logic [INDEX_W-1:0] pick_index;
  // The index alone steers the port
  /* verilator lint_off UNUSEDSIGNAL */
  logic [      N-1:0] pick_grant;
  /* verilator lint_on UNUSEDSIGNAL */

  hd_arb_rr #(
      .N(N)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (!hold && pick_valid && ready),
      .grant      (pick_grant),
      .grant_index(pick_index),
      .grant_valid(pick_valid)
  );

  assign valid = rst_n && (hold || pick_valid);
  assign index = hold ? hold_index : pick_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold <= 1'b0;
    end else begin
      hold <= valid && !ready;
    end
  end

  always_ff @(posedge clk) begin
    hold_index <= index;
  end

  always_comb begin
    for (int requester = 0; requester < N; requester++) begin
      grant[requester] = valid && ready && (index == INDEX_W'(requester));
    end
  end

endmodule
