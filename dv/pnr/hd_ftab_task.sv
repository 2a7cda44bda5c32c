// =============================================================================
// hd_ftab_task.sv: routed task netlist behind the RTL ports
// =============================================================================

// The unit builds the task module with its parameter given, which a netlist
// can't take. Its netlist, renamed hd_ftab_task_routed for these runs, takes
// the RTL's place through this shell, which stops a build at another size.
module hd_ftab_task #(
    parameter int SOURCES = 2
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                  [hd_pkg::HBM_LINE_ADDR_W-1:0] table_line_base,
    input  logic                                                hold,
    output logic                                                idle,
    // tasks
    input  logic                  [                SOURCES-1:0] task_valid,
    output logic                  [                SOURCES-1:0] task_ready,
    input  hd_pkg::hd_slot_task_t [                SOURCES-1:0] task_req,
    // table port
    output logic                                                mem_req_valid,
    input  logic                                                mem_req_ready,
    output hd_pkg::hd_mem_req_t                                 mem_req,
    input  logic                                                mem_rsp_valid,
    input  hd_pkg::hd_mem_rsp_t                                 mem_rsp,
    // outcomes
    output logic                                                control_valid,
    input  logic                                                control_granted,
    input  logic                                                control_ready,
    output hd_pkg::hd_lookup_t                                  control_req,
    output logic                                                done_valid,
    output hd_pkg::hd_ctl_done_t                                done
);
  import hd_pkg::*;
  import hd_ftab_pkg::*;

  localparam int ROUTED_SOURCES = 2;

  if (SOURCES != ROUTED_SOURCES) begin : g_sources
    $fatal(1, "hd_ftab_task was routed with SOURCES = %0d, not %0d", ROUTED_SOURCES, SOURCES);
  end

  hd_ftab_task_routed u_routed (
      .clk            (clk),
      .rst_n          (rst_n),
      .table_line_base(table_line_base),
      .hold           (hold),
      .idle           (idle),
      .task_valid     (task_valid),
      .task_ready     (task_ready),
      .task_req       (task_req),
      .mem_req_valid  (mem_req_valid),
      .mem_req_ready  (mem_req_ready),
      .mem_req        (mem_req),
      .mem_rsp_valid  (mem_rsp_valid),
      .mem_rsp        (mem_rsp),
      .control_valid  (control_valid),
      .control_granted(control_granted),
      .control_ready  (control_ready),
      .control_req    (control_req),
      .done_valid     (done_valid),
      .done           (done)
  );

endmodule
