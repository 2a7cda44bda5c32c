// =============================================================================
// hd_teardown_if.sv: teardown notices towards flow-end accounting
// =============================================================================

interface hd_teardown_if;
  import hd_pkg::*;

  logic         valid;
  logic         ready;
  hd_teardown_t notice;

  modport src(output valid, output notice, input ready);
  modport dst(input valid, input notice, output ready);
endinterface
