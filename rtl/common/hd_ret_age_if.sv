// =============================================================================
// hd_ret_age_if.sv: release of an aged retained span
// =============================================================================

interface hd_ret_age_if;
  import hd_pkg::*;

  logic        valid;
  logic        ready;
  hd_ret_age_t rel;

  modport age(output valid, output rel, input ready);
  modport store(input valid, input rel, output ready);
endinterface
