// =============================================================================
// hd_arb_rr_chk.sv: round-robin arbiter grant and fairness checker
// =============================================================================

module hd_arb_rr_chk #(
    parameter  int N           = 4,
    localparam int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [          N-1:0] request,
    input logic                   advance,
    input logic [          N-1:0] grant,
    input logic [INDEX_WIDTH-1:0] grant_index,
    input logic                   grant_valid
);

  // Grants taken by others while each requester waits
  logic [N-1:0][INDEX_WIDTH:0] passed_over;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed_over <= '0;
    end else begin
      for (int requester = 0; requester < N; requester++) begin
        if (!request[requester] || grant[requester]) begin
          passed_over[requester] <= '0;
        end else if (advance) begin
          passed_over[requester] <= passed_over[requester] + 1'b1;
        end
      end
    end
  end

  a_grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("grant is not one-hot");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0)
  else $error("grant without request");

  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (request != '0))
  else $error("grant_valid disagrees with request");

  a_grant_index :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> grant[grant_index])
  else $error("grant_index disagrees with grant");

  a_advance_granted :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> grant_valid)
  else $error("advance without a grant");

  for (genvar requester = 0; requester < N; requester++) begin : g_requester
    a_no_starvation :
    assert property (@(posedge clk) disable iff (!rst_n)
        passed_over[requester] < (INDEX_WIDTH + 1)'(N))
    else $error("requester %0d passed over %0d times", requester, passed_over[requester]);
  end

endmodule

bind hd_arb_rr hd_arb_rr_chk #(
    .N(N)
) u_arb_rr_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (request),
    .advance    (advance),
    .grant      (grant),
    .grant_index(grant_index),
    .grant_valid(grant_valid)
);
