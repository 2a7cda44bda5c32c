// =============================================================================
// hd_ctx_dlv_if.sv: context delivery into an engine cell
// =============================================================================

interface hd_ctx_dlv_if;
  import hd_pkg::*;

  logic        valid;
  hd_ctx_dlv_t dlv;

  // every engine and the manager observe the bus; the addressed cell takes it
  modport src(output valid, output dlv);
  modport dst(input valid, input dlv);
endinterface
