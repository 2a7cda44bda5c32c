// =============================================================================
// hd_ret_mem.sv: routed memory port netlist behind the RTL ports
// =============================================================================

// The routed netlist of hd_ret_mem has its interfaces as flat ports, so a
// netlist run of the retained-store tests puts this module in the RTL's place
// and renames the netlist's module hd_ret_mem_routed.
module hd_ret_mem
  import hd_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          hd_mem_if.server seg,
          hd_mem_if.server ret,
          hd_mem_if.client mem
);

  hd_ret_mem_routed u_routed (
      .clk            (clk),
      .rst_n          (rst_n),
      .\seg.req_valid (seg.req_valid),
      .\seg.req       (seg.req),
      .\seg.req_ready (seg.req_ready),
      .\seg.rsp_valid (seg.rsp_valid),
      .\seg.rsp       (seg.rsp),
      .\seg.rsp_ready (seg.rsp_ready),
      .\ret.req_valid (ret.req_valid),
      .\ret.req       (ret.req),
      .\ret.req_ready (ret.req_ready),
      .\ret.rsp_valid (ret.rsp_valid),
      .\ret.rsp       (ret.rsp),
      .\ret.rsp_ready (ret.rsp_ready),
      .\mem.req_valid (mem.req_valid),
      .\mem.req       (mem.req),
      .\mem.req_ready (mem.req_ready),
      .\mem.rsp_valid (mem.rsp_valid),
      .\mem.rsp       (mem.rsp),
      .\mem.rsp_ready (mem.rsp_ready)
  );

endmodule
