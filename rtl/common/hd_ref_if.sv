// =============================================================================
// hd_ref_if.sv: reference return from the binder to the manager
// =============================================================================

interface hd_ref_if;
  import hd_pkg::*;

  logic         valid;
  hd_cell_ref_t ref_cell;

  // one return per cycle, always accepted
  modport src(output valid, output ref_cell);
  modport dst(input valid, input ref_cell);
endinterface
