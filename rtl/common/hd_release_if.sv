// =============================================================================
// hd_release_if.sv: frame release into the egress order
// =============================================================================

interface hd_release_if;
  import hd_pkg::*;

  logic        valid;
  logic        ready;
  hd_release_t rel;

  modport src(output valid, output rel, input ready);
  modport dst(input valid, input rel, output ready);
endinterface
