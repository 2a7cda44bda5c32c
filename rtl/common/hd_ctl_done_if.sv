// =============================================================================
// hd_ctl_done_if.sv: control task outcome back to its requester
// =============================================================================

interface hd_ctl_done_if;
  import hd_pkg::*;

  logic         valid;
  hd_ctl_done_t done;

  modport src(output valid, output done);
  modport dst(input valid, input done);
endinterface
