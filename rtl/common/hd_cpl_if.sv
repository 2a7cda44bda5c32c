// =============================================================================
// hd_cpl_if.sv: task completion from an engine to the binder
// =============================================================================

interface hd_cpl_if;
  import hd_pkg::*;

  logic    valid;
  logic    ready;
  hd_cpl_t cpl;

  modport src(output valid, output cpl, input ready);
  modport dst(input valid, input cpl, output ready);
endinterface
