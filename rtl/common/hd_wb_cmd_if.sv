// =============================================================================
// hd_wb_cmd_if.sv: write-back command from the manager to the binder
// =============================================================================

interface hd_wb_cmd_if;
  import hd_pkg::*;

  logic       valid;
  logic       ready;
  hd_wb_cmd_t cmd;

  modport src(output valid, output cmd, input ready);
  modport dst(input valid, input cmd, output ready);
endinterface
