// =============================================================================
// hd_ret_mem.sv: segment memory port shared by two stores
// =============================================================================

// The top tag bit names the store. hd_seg leaves it clear and this module
// sets it on every retained-store request, so responses are steered by it.
module hd_ret_mem
  import hd_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          hd_mem_if.server seg,
          hd_mem_if.server ret,
          hd_mem_if.client mem
);

  localparam int STORE_SEG = 0;
  localparam int STORE_RET = 1;

  // ---------------------------------------------------------------------------
  // Request
  // ---------------------------------------------------------------------------

  // One store has the port in each cycle, named by a register, so neither
  // store's valid steers the other's request. The turn passes when the other
  // store is waiting and the port is not stalled, which alternates two busy
  // stores cycle by cycle. A store that starts alone while the other has the
  // turn loses one cycle.
  logic        turn;
  logic        stalled;
  logic        other_valid;
  hd_mem_req_t ret_req;

  assign stalled = mem.req_valid && !mem.req_ready;
  assign other_valid = (turn == 1'(STORE_RET)) ? seg.req_valid : ret.req_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn <= 1'(STORE_SEG);
    end else if (!stalled && other_valid) begin
      turn <= !turn;
    end
  end

  always_comb begin
    ret_req = ret.req;
    ret_req.tag[TAG_W-1] = 1'b1;
  end

  assign mem.req_valid = (turn == 1'(STORE_RET)) ? ret.req_valid : seg.req_valid;
  assign mem.req = (turn == 1'(STORE_RET)) ? ret_req : seg.req;
  assign seg.req_ready = (turn == 1'(STORE_SEG)) && mem.req_ready;
  assign ret.req_ready = (turn == 1'(STORE_RET)) && mem.req_ready;

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------

  logic to_ret;

  assign to_ret = mem.rsp.tag[TAG_W-1];
  assign seg.rsp_valid = mem.rsp_valid && !to_ret;
  assign ret.rsp_valid = mem.rsp_valid && to_ret;
  assign seg.rsp = mem.rsp;
  assign ret.rsp = mem.rsp;
  assign mem.rsp_ready = to_ret ? ret.rsp_ready : seg.rsp_ready;

endmodule
