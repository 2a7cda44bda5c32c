// =============================================================================
// hd_cmgr.sv: routed context manager behind the RTL ports
// =============================================================================

// The routed netlist of hd_cmgr has its interfaces as flat ports, so a
// netlist run of the context manager tests puts this module in the RTL's
// place and renames the netlist's module hd_cmgr_routed. The unit is routed
// at 20 engines of two cells, and the shell stops a build at any other size.
module hd_cmgr
  import hd_pkg::*;
#(
    parameter int ENGINE_COUNT = ENGINES,
    parameter int CELL_COUNT   = CELLS
) (
    input logic    clk,
    input logic    rst_n,
    input hd_cfg_t cfg,

    hd_lookup_if.dst  lookup,
    hd_lookup_if.dst  control,
    hd_task_if.src    task_out,
    hd_ctx_req_if.src ctx_req,
    hd_ctx_dlv_if.dst ctx_dlv,
    hd_release_if.src drop_out,
    hd_ref_if.dst     ref_in,
    hd_wb_cmd_if.src  wb_cmd,
    hd_wb_done_if.dst wb_done,
    hd_desc_wr_if.dst desc_wr,

    input logic [PAGE_W:0] pages_free,

    output logic idle,
    output logic stat_lookup,
    output logic stat_cell_hit,
    output logic stat_cell_miss,
    output logic stat_ref_cap_drop,
    output logic stat_page_limit_drop
);

  localparam int ROUTED_ENGINES = 20;
  localparam int ROUTED_CELLS = 2;

  if (ENGINE_COUNT != ROUTED_ENGINES || CELL_COUNT != ROUTED_CELLS) begin : g_size
    $fatal(
        1,
        "hd_cmgr was routed with %0d engines of %0d cells, not %0d of %0d",
        ROUTED_ENGINES,
        ROUTED_CELLS,
        ENGINE_COUNT,
        CELL_COUNT
    );
  end

  hd_cmgr_routed u_routed (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (cfg),
      .pages_free           (pages_free),
      .idle                 (idle),
      .stat_lookup          (stat_lookup),
      .stat_cell_hit        (stat_cell_hit),
      .stat_cell_miss       (stat_cell_miss),
      .stat_ref_cap_drop    (stat_ref_cap_drop),
      .stat_page_limit_drop (stat_page_limit_drop),
      .\lookup.valid        (lookup.valid),
      .\lookup.req          (lookup.req),
      .\lookup.ready        (lookup.ready),
      .\control.valid       (control.valid),
      .\control.req         (control.req),
      .\control.ready       (control.ready),
      .\task_out.valid      (task_out.valid),
      .\task_out.task_entry (task_out.task_entry),
      .\ctx_req.valid       (ctx_req.valid),
      .\ctx_req.req         (ctx_req.req),
      .\ctx_req.ready       (ctx_req.ready),
      .\ctx_dlv.valid       (ctx_dlv.valid),
      .\ctx_dlv.dlv         (ctx_dlv.dlv),
      .\drop_out.valid      (drop_out.valid),
      .\drop_out.rel        (drop_out.rel),
      .\drop_out.ready      (drop_out.ready),
      .\ref_in.valid        (ref_in.valid),
      .\ref_in.ref_cell     (ref_in.ref_cell),
      .\wb_cmd.valid        (wb_cmd.valid),
      .\wb_cmd.cmd          (wb_cmd.cmd),
      .\wb_cmd.ready        (wb_cmd.ready),
      .\wb_done.valid       (wb_done.valid),
      .\wb_done.done        (wb_done.done),
      .\desc_wr.valid       (desc_wr.valid),
      .\desc_wr.handle      (desc_wr.handle),
      .\desc_wr.desc        (desc_wr.desc)
  );

endmodule
