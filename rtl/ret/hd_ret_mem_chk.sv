// =============================================================================
// hd_ret_mem_chk.sv: turn and handshakes of the shared segment port
// =============================================================================

module hd_ret_mem_chk
  import hd_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        turn,
    input logic        seg_req_valid,
    input logic        seg_req_ready,
    input hd_mem_req_t seg_req,
    input logic        ret_req_valid,
    input logic        ret_req_ready,
    input hd_mem_req_t ret_req,
    input logic        mem_req_valid,
    input logic        mem_req_ready,
    input hd_mem_req_t mem_req
);

  a_turn_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(turn))
  else $error("turn of the segment port is unknown");

  a_one_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !(seg_req_ready && ret_req_ready))
  else $error("both stores taken in one cycle");

  // The port carries the store of the turn, and only that store is taken
  a_turn_carried :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_req_valid == (turn ? ret_req_valid : seg_req_valid) &&
      (seg_req_ready == (!turn && mem_req_ready)) && (ret_req_ready == (turn && mem_req_ready)))
  else $error("segment port does not follow its turn");

  a_turn_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_req_valid && !mem_req_ready |=> $stable(turn))
  else $error("turn moved while the port was stalled");

  // A waiting store gets the port within two cycles unless it stalls
  a_turn_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
      (turn ? seg_req_valid : ret_req_valid) && !(mem_req_valid && !mem_req_ready) |=> $changed(
      turn
  ))
  else $error("turn kept from a waiting store");

  hd_hs_chk #(
      .WIDTH($bits(hd_mem_req_t))
  ) u_seg_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(seg_req_valid),
      .ready(seg_req_ready),
      .data (seg_req)
  );

  hd_hs_chk #(
      .WIDTH($bits(hd_mem_req_t))
  ) u_ret_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(ret_req_valid),
      .ready(ret_req_ready),
      .data (ret_req)
  );

  hd_hs_chk #(
      .WIDTH($bits(hd_mem_req_t))
  ) u_mem_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(mem_req_valid),
      .ready(mem_req_ready),
      .data (mem_req)
  );

endmodule

bind hd_ret_mem hd_ret_mem_chk u_ret_mem_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .turn         (turn),
    .seg_req_valid(seg.req_valid),
    .seg_req_ready(seg.req_ready),
    .seg_req      (seg.req),
    .ret_req_valid(ret.req_valid),
    .ret_req_ready(ret.req_ready),
    .ret_req      (ret.req),
    .mem_req_valid(mem.req_valid),
    .mem_req_ready(mem.req_ready),
    .mem_req      (mem.req)
);
