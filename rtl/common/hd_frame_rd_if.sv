// =============================================================================
// hd_frame_rd_if.sv: frame beat read by page and beat
// =============================================================================

interface hd_frame_rd_if;
  import hd_pkg::*;

  logic              req_valid;
  logic              req_ready;
  logic [PAGE_W-1:0] req_page;
  logic [BEAT_W-1:0] req_beat;
  logic              rsp_valid;
  logic [DATA_W-1:0] rsp_data;
  logic [PAGE_W-1:0] rsp_next_page;

  // responses return in request order and are always accepted
  modport client(
      output req_valid,
      output req_page,
      output req_beat,
      input req_ready,
      input rsp_valid,
      input rsp_data,
      input rsp_next_page
  );
  modport store(
      input req_valid,
      input req_page,
      input req_beat,
      output req_ready,
      output rsp_valid,
      output rsp_data,
      output rsp_next_page
  );
endinterface
