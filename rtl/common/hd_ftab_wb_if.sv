// =============================================================================
// hd_ftab_wb_if.sv: slot-changing write-backs from the binder to the flow table
// =============================================================================

interface hd_ftab_wb_if;
  import hd_pkg::*;

  logic            req_valid;
  logic            req_ready;
  hd_ftab_wb_t     req;
  logic            rsp_valid;
  hd_ftab_wb_rsp_t rsp;

  // the response comes once every write of the operation is in the write queue
  modport client(output req_valid, output req, input req_ready, input rsp_valid, input rsp);
  modport table_side(input req_valid, input req, output req_ready, output rsp_valid, output rsp);
endinterface
