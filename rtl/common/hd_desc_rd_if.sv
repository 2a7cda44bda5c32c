// =============================================================================
// hd_desc_rd_if.sv: descriptor read by frame handle
// =============================================================================

interface hd_desc_rd_if;
  import hd_pkg::*;

  logic                    req_valid;
  logic                    req_ready;
  logic     [HANDLE_W-1:0] req_handle;
  logic                    rsp_valid;
  logic     [HANDLE_W-1:0] rsp_handle;
  hd_desc_t                rsp_desc;

  // responses return in request order and are always accepted
  modport client(
      output req_valid,
      output req_handle,
      input req_ready,
      input rsp_valid,
      input rsp_handle,
      input rsp_desc
  );
  modport store(
      input req_valid,
      input req_handle,
      output req_ready,
      output rsp_valid,
      output rsp_handle,
      output rsp_desc
  );
endinterface
