// =============================================================================
// hd_snap_if.sv: atomic cell snapshot read for write-back
// =============================================================================

interface hd_snap_if;
  import hd_pkg::*;

  logic                        req_valid;
  logic                        req_ready;
  logic         [ENGINE_W-1:0] req_engine;
  logic         [  CELL_W-1:0] req_cell;
  logic                        rsp_valid;
  hd_snapshot_t                rsp;

  // one snapshot in flight per engine; the response is always accepted
  modport client(
      output req_valid,
      output req_engine,
      output req_cell,
      input req_ready,
      input rsp_valid,
      input rsp
  );
  modport engine(
      input req_valid,
      input req_engine,
      input req_cell,
      output req_ready,
      output rsp_valid,
      output rsp
  );
endinterface
