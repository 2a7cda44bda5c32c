// =============================================================================
// hd_hit_if.sv: hit block words towards the hit ring
// =============================================================================

interface hd_hit_if;
  import hd_pkg::*;

  logic                   valid;
  logic                   ready;
  logic [HOST_DATA_W-1:0] data;
  logic                   last;

  modport src(output valid, output data, output last, input ready);
  modport dst(input valid, input data, input last, output ready);
endinterface
