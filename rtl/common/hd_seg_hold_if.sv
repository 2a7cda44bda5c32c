// =============================================================================
// hd_seg_hold_if.sv: hold request from a sequencer to the segment store
// =============================================================================

interface hd_seg_hold_if;
  import hd_pkg::*;

  logic         req_valid;
  logic         req_ready;
  hd_hold_req_t req;
  logic         rsp_valid;
  hd_hold_rsp_t rsp;

  // responses return in request order and are always accepted
  modport tcp(output req_valid, output req, input req_ready, input rsp_valid, input rsp);
  modport store(input req_valid, input req, output req_ready, output rsp_valid, output rsp);
endinterface
