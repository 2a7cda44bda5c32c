// =============================================================================
// hd_mem_pick_chk.sv: grant data and round-robin rules of hd_mem_pick
// =============================================================================

module hd_mem_pick_chk #(
    parameter  int N           = 4,
    parameter  int WIDTH       = 1,
    localparam int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [          N-1:0][WIDTH-1:0] request_data,
    input logic [INDEX_WIDTH-1:0]            grant_index,
    input logic                              grant_valid,
    input logic [      WIDTH-1:0]            grant_data
);

  a_grant_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |-> grant_data == request_data[grant_index])
  else $error("grant_data is not the data of requester %0d", grant_index);

endmodule

bind hd_mem_pick hd_mem_pick_chk #(
    .N    (N),
    .WIDTH(WIDTH)
) u_pick_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .request_data(request_data),
    .grant_index (grant_index),
    .grant_valid (grant_valid),
    .grant_data  (grant_data)
);

// The grants follow the rules of the round-robin arbiter
bind hd_mem_pick hd_arb_rr_chk #(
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
