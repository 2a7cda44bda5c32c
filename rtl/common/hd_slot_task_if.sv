// =============================================================================
// hd_slot_task_if.sv: task by slot from the timer wheel and segment store
// =============================================================================

interface hd_slot_task_if;
  import hd_pkg::*;

  logic          valid;
  logic          ready;
  hd_slot_task_t req;

  modport src(output valid, output req, input ready);
  modport dst(input valid, input req, output ready);
endinterface
