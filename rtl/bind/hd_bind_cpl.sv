// =============================================================================
// hd_bind_cpl.sv: completion merge, release and reference return
// =============================================================================

// The completion order is the order of the merge FIFO. A head with a frame
// leaves only when egress takes its release, and its reference return follows
// one cycle later from a register, so a reference never overtakes its release.
module hd_bind_cpl
  import hd_pkg::*;
#(
    parameter int MERGE_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Engine completions
    input  logic    [ENGINES-1:0] cpl_valid,
    output logic    [ENGINES-1:0] cpl_ready,
    input  hd_cpl_t [ENGINES-1:0] cpl_data,

    // Release to egress
    output logic        release_valid,
    input  logic        release_ready,
    output hd_release_t release_rel,

    // Reference return
    output logic         ref_valid,
    output hd_cell_ref_t ref_cell,

    // Control task outcome
    output logic         ctl_valid,
    output hd_ctl_done_t ctl_done,

    // An expiry found the flow idle
    output logic                expire_valid,
    output logic [ENGINE_W-1:0] expire_engine,
    output logic [  CELL_W-1:0] expire_cell,

    // A job of the write-back has ended
    output logic                job_valid,
    output logic [ENGINE_W-1:0] job_engine,
    output logic [  CELL_W-1:0] job_cell,

    output logic stat_completion
);

  localparam int ARB_W = $clog2(ENGINES);

  // ---------------------------------------------------------------------------
  // Round robin merge
  // ---------------------------------------------------------------------------

  logic    [ENGINES-1:0] grant;
  // The one-hot grant drives the data select
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [  ARB_W-1:0] grant_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  grant_valid;
  logic                  merge_ready;
  logic                  merge_push;
  hd_cpl_t               merge_data;

  hd_arb_rr #(
      .N(ENGINES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (cpl_valid),
      .advance    (merge_push),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  assign merge_push = grant_valid && merge_ready && rst_n;
  always_comb begin
    merge_data = '0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (grant[engine]) begin
        merge_data = merge_data | cpl_data[engine];
      end
    end
  end

  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      cpl_ready[engine] = grant[engine] && merge_ready && rst_n;
    end
  end

  // ---------------------------------------------------------------------------
  // Completion order
  // ---------------------------------------------------------------------------

  logic    head_valid;
  logic    head_pop;
  hd_cpl_t head;

  // The occupancy is not needed, since in_ready already says full
  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH($bits(hd_cpl_t)),
      .DEPTH(MERGE_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (merge_push),
      .in_ready (merge_ready),
      .in_data  (merge_data),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign release_valid = head_valid && head.has_frame;
  assign release_rel = '{handle: head.handle, verdict: head.verdict, strip: head.strip};
  assign head_pop = head_valid && (!head.has_frame || release_ready);

  // ---------------------------------------------------------------------------
  // Reference return and control outcome
  // ---------------------------------------------------------------------------

  // A RELEASE task is a job of the write-back, which the cell runs without a
  // reference, so its end goes back to the write-back. It follows every
  // frame that the job delivered.
  logic head_task;
  logic head_job;

  assign head_task = head_pop && !head.readback && (head.kind != TASK_RELEASE);
  assign head_job  = head_pop && !head.readback && (head.kind == TASK_RELEASE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_valid       <= 1'b0;
      ctl_valid       <= 1'b0;
      expire_valid    <= 1'b0;
      job_valid       <= 1'b0;
      stat_completion <= 1'b0;
    end else begin
      ref_valid <= head_task;
      ctl_valid <= head_task && (head.kind != TASK_PACKET);
      expire_valid <= head_task && (head.kind == TASK_EXPIRY) && !head.flow_active;
      job_valid <= head_job;
      stat_completion <= head_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop) begin
      job_engine <= head.engine;
      job_cell <= head.cell_index;
      ref_cell <= '{engine: head.engine, cell_index: head.cell_index};
      ctl_done <= '{
          kind: head.kind,
          tag: head.handle,
          found: 1'b1,
          flow_active: head.flow_active,
          ret: head.ret
      };
      expire_engine <= head.engine;
      expire_cell <= head.cell_index;
    end
  end

endmodule
