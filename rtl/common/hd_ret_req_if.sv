// =============================================================================
// hd_ret_req_if.sv: retained-store request from a sequencer
// =============================================================================

interface hd_ret_req_if;
  import hd_pkg::*;

  logic        req_valid;
  logic        req_ready;
  hd_ret_req_t req;
  logic        rsp_valid;
  hd_ret_rsp_t rsp;

  // responses name their cell, can return out of request order and are
  // always accepted, one a cycle
  modport tcp(output req_valid, output req, input req_ready, input rsp_valid, input rsp);
  modport store(input req_valid, input req, output req_ready, output rsp_valid, output rsp);
endinterface
