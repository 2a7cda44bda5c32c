// =============================================================================
// hd_page_free_if.sv: frame release back to the page allocator
// =============================================================================

interface hd_page_free_if;
  import hd_pkg::*;

  logic                valid;
  logic                ready;
  logic [HANDLE_W-1:0] handle;

  modport src(output valid, output handle, input ready);
  modport dst(input valid, input handle, output ready);
endinterface
