// =============================================================================
// hd_arb_rr.sv: round-robin arbiter
// =============================================================================

// The grant goes to the lowest requester above the last one taken, or else to
// the lowest requester. The pointer moves only when advance is high.
module hd_arb_rr #(
    parameter  int N           = 4,
    localparam int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [          N-1:0] request,
    input  logic                   advance,
    output logic [          N-1:0] grant,
    output logic [INDEX_WIDTH-1:0] grant_index,
    output logic                   grant_valid
);

  logic [          N-1:0] above_mask;
  logic [          N-1:0] above_request;
  logic [INDEX_WIDTH-1:0] above_index;
  logic                   above_found;
  logic [INDEX_WIDTH-1:0] any_index;

  assign above_request = request & above_mask;

  hd_prio_enc #(
      .N(N)
  ) u_above (
      .request(above_request),
      .index  (above_index),
      .found  (above_found)
  );

  hd_prio_enc #(
      .N(N)
  ) u_any (
      .request(request),
      .index  (any_index),
      .found  (grant_valid)
  );

  assign grant_index = above_found ? above_index : any_index;

  always_comb begin
    grant = '0;
    if (grant_valid) begin
      grant[grant_index] = 1'b1;
    end
  end

  // Requesters above the grant, none after the highest
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      above_mask <= '1;
    end else if (advance && grant_valid) begin
      for (int position = 0; position < N; position++) begin
        above_mask[position] <= INDEX_WIDTH'(position) > grant_index;
      end
    end
  end

endmodule
