// =============================================================================
// hd_load_if.sv: automaton image writes into every engine
// =============================================================================

interface hd_load_if;
  import hd_pkg::*;

  logic     valid;
  hd_load_t load;

  modport src(output valid, output load);
  modport dst(input valid, input load);
endinterface
