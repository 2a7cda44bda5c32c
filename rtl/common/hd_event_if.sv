// =============================================================================
// hd_event_if.sv: event records towards the event ring
// =============================================================================

interface hd_event_if;
  import hd_pkg::*;

  logic      valid;
  logic      ready;
  hd_event_t event_rec;

  modport src(output valid, output event_rec, input ready);
  modport dst(input valid, input event_rec, output ready);
endinterface
