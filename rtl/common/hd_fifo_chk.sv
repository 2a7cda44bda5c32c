// =============================================================================
// hd_fifo_chk.sv: FIFO occupancy and output handshake checker
// =============================================================================

module hd_fifo_chk #(
    parameter  int WIDTH       = 32,
    parameter  int DEPTH       = 4,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_ready,
    input logic                   out_valid,
    input logic                   out_ready,
    input logic [      WIDTH-1:0] out_data,
    input logic [COUNT_WIDTH-1:0] count
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  a_flags_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_ready, out_valid, count}))
  else $error("FIFO flags are unknown");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < COUNT_WIDTH'(DEPTH))
  else $error("push accepted while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !out_valid)
  else $error("out_valid while empty");

  // The range check is void when the count width cannot pass DEPTH
  if ((1 << COUNT_WIDTH) - 1 > DEPTH) begin : g_range
    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_WIDTH'(DEPTH))
    else $error("count above DEPTH");
  end

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(
      count + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop)
  ))
  else $error("count does not follow pushes and pops");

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

bind hd_fifo hd_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind hd_fifo_ram hd_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
