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

  localparam int STORES = 2;
  localparam int STORE_SEG = 0;
  localparam int STORE_RET = 1;

  logic        [STORES-1:0] request;
  // The index alone steers the port
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [STORES-1:0] grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     grant_index;
  logic                     grant_valid;
  hd_mem_req_t              ret_req;
  logic                     hold;
  logic                     hold_index;
  logic                     chosen;

  // Request
  assign request = {ret.req_valid, seg.req_valid};

  hd_arb_rr #(
      .N(STORES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (!hold && grant_valid && mem.req_ready),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // A stalled request keeps the port until it is taken
  assign chosen = hold ? hold_index : grant_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold <= 1'b0;
    end else begin
      hold <= mem.req_valid && !mem.req_ready;
    end
  end

  always_ff @(posedge clk) begin
    hold_index <= chosen;
  end

  always_comb begin
    ret_req = ret.req;
    ret_req.tag[TAG_W-1] = 1'b1;
  end

  assign mem.req_valid = rst_n && (hold || grant_valid);
  assign mem.req = chosen ? ret_req : seg.req;
  assign seg.req_ready = rst_n && (chosen == 1'(STORE_SEG)) && mem.req_ready;
  assign ret.req_ready = rst_n && (chosen == 1'(STORE_RET)) && mem.req_ready;

  // Response
  logic to_ret;

  assign to_ret = mem.rsp.tag[TAG_W-1];
  assign seg.rsp_valid = mem.rsp_valid && !to_ret;
  assign ret.rsp_valid = mem.rsp_valid && to_ret;
  assign seg.rsp = mem.rsp;
  assign ret.rsp = mem.rsp;
  assign mem.rsp_ready = to_ret ? ret.rsp_ready : seg.rsp_ready;

endmodule
