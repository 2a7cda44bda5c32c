// =============================================================================
// hd_ctx_req_if.sv: context requests from the manager to the flow table
// =============================================================================

interface hd_ctx_req_if;
  import hd_pkg::*;

  logic        valid;
  logic        ready;
  hd_ctx_req_t req;

  modport src(output valid, output req, input ready);
  modport dst(input valid, input req, output ready);
endinterface
