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
  logic                        job_valid;
  logic         [  CELL_W-1:0] job_cell;
  logic                        job_end;

  // One snapshot in flight per engine; the response is always accepted. A
  // job asks the cell's engine to release the flow's held segments, or with
  // job_end to end the flow untracked, during the cell's write-back. It is
  // always taken, and its completion returns through the binder.
  modport client(
      output req_valid,
      output req_engine,
      output req_cell,
      input req_ready,
      input rsp_valid,
      input rsp,
      output job_valid,
      output job_cell,
      output job_end
  );
  modport engine(
      input req_valid,
      input req_engine,
      input req_cell,
      output req_ready,
      output rsp_valid,
      output rsp,
      input job_valid,
      input job_cell,
      input job_end
  );
endinterface
