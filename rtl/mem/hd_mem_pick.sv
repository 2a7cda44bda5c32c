// =============================================================================
// hd_mem_pick.sv: round-robin arbiter that returns the winner's data
// =============================================================================

// Grants exactly as hd_arb_rr does. Each requester's data travels with it
// through the arbiter trees, so the data of the grant needs no select by
// grant_index.
module hd_mem_pick #(
    parameter  int N           = 4,
    parameter  int WIDTH       = 1,
    localparam int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [          N-1:0]            request,
    input  logic [          N-1:0][WIDTH-1:0] request_data,
    input  logic                              advance,
    output logic [          N-1:0]            grant,
    output logic [INDEX_WIDTH-1:0]            grant_index,
    output logic                              grant_valid,
    output logic [      WIDTH-1:0]            grant_data
);

  logic [          N-1:0] above_mask;
  logic [          N-1:0] above_request;
  logic                   above_found;
  logic [INDEX_WIDTH-1:0] above_index;
  logic [      WIDTH-1:0] above_data;
  logic [INDEX_WIDTH-1:0] any_index;
  logic [      WIDTH-1:0] any_data;

  assign above_request = request & above_mask;

  hd_mem_pick_tree #(
      .N    (N),
      .WIDTH(WIDTH)
  ) u_above (
      .request     (above_request),
      .request_data(request_data),
      .found       (above_found),
      .index       (above_index),
      .data        (above_data)
  );

  hd_mem_pick_tree #(
      .N    (N),
      .WIDTH(WIDTH)
  ) u_any (
      .request     (request),
      .request_data(request_data),
      .found       (grant_valid),
      .index       (any_index),
      .data        (any_data)
  );

  assign grant_index = above_found ? above_index : any_index;
  assign grant_data  = above_found ? above_data : any_data;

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
