// =============================================================================
// hd_lookup_if.sv: flow lookup requests into the context manager
// =============================================================================

interface hd_lookup_if;
  import hd_pkg::*;

  logic       valid;
  logic       ready;
  hd_lookup_t req;

  modport src(output valid, output req, input ready);
  modport dst(input valid, input req, output ready);
endinterface
