// =============================================================================
// hd_wb_done_if.sv: write-back result to the manager and the cell
// =============================================================================

interface hd_wb_done_if;
  import hd_pkg::*;

  logic        valid;
  hd_wb_done_t done;

  // always accepted
  modport src(output valid, output done);
  modport dst(input valid, input done);
endinterface
