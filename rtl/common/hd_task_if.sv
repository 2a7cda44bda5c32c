// =============================================================================
// hd_task_if.sv: task dispatch from the manager to the engines
// =============================================================================

interface hd_task_if;
  import hd_pkg::*;

  logic     valid;
  hd_task_t task_entry;

  // the addressed engine always accepts; its queue has room for every reference
  modport src(output valid, output task_entry);
  modport dst(input valid, input task_entry);
endinterface
