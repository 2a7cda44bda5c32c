// =============================================================================
// hd_seg_dlv_if.sv: read-back frames and skipped ranges to an engine
// =============================================================================

interface hd_seg_dlv_if;
  import hd_pkg::*;

  logic                 valid;
  hd_dlv_t              dlv;
  logic                 credit;
  logic    [CELL_W-1:0] credit_cell;

  // the engine always accepts; credit returns one frame of the cell's run
  modport lane(input valid, input dlv, output credit, output credit_cell);
  modport store(output valid, output dlv, input credit, input credit_cell);
endinterface
