// =============================================================================
// hd_desc_wr_if.sv: descriptor write into the descriptor store
// =============================================================================

interface hd_desc_wr_if;
  import hd_pkg::*;

  logic                    valid;
  logic     [HANDLE_W-1:0] handle;
  hd_desc_t                desc;

  modport src(output valid, output handle, output desc);
  modport dst(input valid, input handle, input desc);
endinterface
