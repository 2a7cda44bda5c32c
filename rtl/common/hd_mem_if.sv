// =============================================================================
// hd_mem_if.sv: one source port of the memory master
// =============================================================================

interface hd_mem_if;
  import hd_pkg::*;

  logic        req_valid;
  logic        req_ready;
  hd_mem_req_t req;
  logic        rsp_valid;
  logic        rsp_ready;
  hd_mem_rsp_t rsp;

  // a read taken after a write to its line, on any port, returns that write
  modport client(
      output req_valid,
      output req,
      input req_ready,
      input rsp_valid,
      input rsp,
      output rsp_ready
  );
  modport server(
      input req_valid,
      input req,
      output req_ready,
      output rsp_valid,
      output rsp,
      input rsp_ready
  );
endinterface
