// =============================================================================
// hd_bind.sv: completion merge, reference return and write-back
// =============================================================================

module hd_bind
  import hd_pkg::*;
#(
    parameter int MERGE_DEPTH = 4,
    // An insert holds its entry over the flow table's queue, reads and
    // writes, so 16 entries keep up with 0.35 write-backs per cycle
    parameter int WB_ENTRIES  = 16
) (
    input logic    clk,
    input logic    rst_n,
    // Only the table base is used
    /* verilator lint_off UNUSEDSIGNAL */
    input hd_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Completions
    hd_cpl_if.dst      cpl        [ENGINES],
    hd_release_if.src  release_out,
    hd_ref_if.src      ref_out,
    hd_ctl_done_if.src ctl_done,

    // Write-back
           hd_wb_cmd_if.dst                     wb_cmd,
           hd_snap_if.client                    snap               [ENGINES],
           hd_mem_if.client                     mem,
           hd_ftab_wb_if.client                 ftab_wb,
           hd_teardown_if.src                   teardown,
           hd_wb_done_if.src                    wb_done,
    // Only the engine and cell of a delivery are used
    /* verilator lint_off UNUSEDSIGNAL */
           hd_ctx_dlv_if.dst                    ctx_dlv,
    /* verilator lint_on UNUSEDSIGNAL */

    // Slots of holding flows whose insert was taken, to the segment store
    output logic                 note_valid,
    input  logic                 note_ready,
    output logic [ HOLDER_W-1:0] note_holder,
    output logic [FLOW_ID_W-1:0] note_flow_id,
    output logic [   SLOT_W-1:0] note_slot,

    // Statistics
    output logic stat_completion,
    output logic stat_state_write,
    output logic stat_teardown
);

  // ---------------------------------------------------------------------------
  // Interface arrays as vectors
  // ---------------------------------------------------------------------------

  logic         [ ENGINES-1:0] cpl_valid;
  logic         [ ENGINES-1:0] cpl_ready;
  hd_cpl_t      [ ENGINES-1:0] cpl_data;
  logic         [ ENGINES-1:0] snap_req_valid;
  logic         [ ENGINES-1:0] snap_req_ready;
  logic         [ENGINE_W-1:0] snap_req_engine;
  logic         [  CELL_W-1:0] snap_req_cell;
  logic         [ ENGINES-1:0] snap_rsp_valid;
  hd_snapshot_t [ ENGINES-1:0] snap_rsp;
  logic         [ ENGINES-1:0] job_valid;
  logic         [  CELL_W-1:0] job_cell;
  logic                        job_end;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    assign cpl_valid[engine] = cpl[engine].valid;
    assign cpl_data[engine] = cpl[engine].cpl;
    assign cpl[engine].ready = cpl_ready[engine];

    assign snap[engine].req_valid = snap_req_valid[engine];
    assign snap[engine].req_engine = snap_req_engine;
    assign snap[engine].req_cell = snap_req_cell;
    assign snap_req_ready[engine] = snap[engine].req_ready;
    assign snap_rsp_valid[engine] = snap[engine].rsp_valid;
    assign snap_rsp[engine] = snap[engine].rsp;
    assign snap[engine].job_valid = job_valid[engine];
    assign snap[engine].job_cell = job_cell;
    assign snap[engine].job_end = job_end;
  end

  // ---------------------------------------------------------------------------
  // Completions
  // ---------------------------------------------------------------------------

  logic                expire_valid;
  logic [ENGINE_W-1:0] expire_engine;
  logic [  CELL_W-1:0] expire_cell;
  logic                job_done_valid;
  logic [ENGINE_W-1:0] job_done_engine;
  logic [  CELL_W-1:0] job_done_cell;

  hd_bind_cpl #(
      .MERGE_DEPTH(MERGE_DEPTH)
  ) u_cpl (
      .clk            (clk),
      .rst_n          (rst_n),
      .cpl_valid      (cpl_valid),
      .cpl_ready      (cpl_ready),
      .cpl_data       (cpl_data),
      .release_valid  (release_out.valid),
      .release_ready  (release_out.ready),
      .release_rel    (release_out.rel),
      .ref_valid      (ref_out.valid),
      .ref_cell       (ref_out.ref_cell),
      .ctl_valid      (ctl_done.valid),
      .ctl_done       (ctl_done.done),
      .expire_valid   (expire_valid),
      .expire_engine  (expire_engine),
      .expire_cell    (expire_cell),
      .job_valid      (job_done_valid),
      .job_engine     (job_done_engine),
      .job_cell       (job_done_cell),
      .stat_completion(stat_completion)
  );

  // ---------------------------------------------------------------------------
  // Write-back
  // ---------------------------------------------------------------------------

  hd_bind_wb #(
      .ENTRIES(WB_ENTRIES)
  ) u_wb (
      .clk             (clk),
      .rst_n           (rst_n),
      .table_line_base (cfg.table_base[HBM_ADDR_W-1:HBM_ADDR_W-HBM_LINE_ADDR_W]),
      .cmd_valid       (wb_cmd.valid),
      .cmd_ready       (wb_cmd.ready),
      .cmd             (wb_cmd.cmd),
      .snap_req_valid  (snap_req_valid),
      .snap_req_ready  (snap_req_ready),
      .snap_req_engine (snap_req_engine),
      .snap_req_cell   (snap_req_cell),
      .snap_rsp_valid  (snap_rsp_valid),
      .snap_rsp        (snap_rsp),
      .job_valid       (job_valid),
      .job_cell        (job_cell),
      .job_end         (job_end),
      .job_done_valid  (job_done_valid),
      .job_done_engine (job_done_engine),
      .job_done_cell   (job_done_cell),
      .expire_valid    (expire_valid),
      .expire_engine   (expire_engine),
      .expire_cell     (expire_cell),
      .dlv_valid       (ctx_dlv.valid),
      .dlv_engine      (ctx_dlv.dlv.engine),
      .dlv_cell        (ctx_dlv.dlv.cell_index),
      .mem_req_valid   (mem.req_valid),
      .mem_req_ready   (mem.req_ready),
      .mem_req         (mem.req),
      .mem_rsp_ready   (mem.rsp_ready),
      .ftab_req_valid  (ftab_wb.req_valid),
      .ftab_req_ready  (ftab_wb.req_ready),
      .ftab_req        (ftab_wb.req),
      .ftab_rsp_valid  (ftab_wb.rsp_valid),
      .ftab_rsp        (ftab_wb.rsp),
      .teardown_valid  (teardown.valid),
      .teardown_ready  (teardown.ready),
      .teardown_notice (teardown.notice),
      .note_valid      (note_valid),
      .note_ready      (note_ready),
      .note_holder     (note_holder),
      .note_flow_id    (note_flow_id),
      .note_slot       (note_slot),
      .done_valid      (wb_done.valid),
      .done            (wb_done.done),
      .stat_state_write(stat_state_write),
      .stat_teardown   (stat_teardown)
  );

endmodule
