// =============================================================================
// hd_bind_cpl_fv_chk.sv: completion merge proof properties for simulation
// =============================================================================

// The simulator keeps every accepted completion in merge order, where the
// proof follows one chosen completion. The round-robin bound is checked in
// simulation by a_no_starvation of the arbiter's own checker.
module hd_bind_cpl_fv_chk
  import hd_pkg::*;
#(
    parameter int MERGE_DEPTH = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic         [ ENGINES-1:0] cpl_valid,
    input logic         [ ENGINES-1:0] cpl_ready,
    input hd_cpl_t      [ ENGINES-1:0] cpl_data,
    input logic                        release_valid,
    input logic                        release_ready,
    input hd_release_t                 release_rel,
    input logic                        ref_valid,
    input hd_cell_ref_t                ref_cell,
    input logic                        ctl_valid,
    input hd_ctl_done_t                ctl_done,
    input logic                        expire_valid,
    input logic         [ENGINE_W-1:0] expire_engine,
    input logic         [  CELL_W-1:0] expire_cell,
    input logic                        job_valid,
    input logic         [ENGINE_W-1:0] job_engine,
    input logic         [  CELL_W-1:0] job_cell,
    input logic                        stat_completion
);

  localparam int ORDER_DEPTH = MERGE_DEPTH + 2;
  localparam int ORDER_W = $clog2(ORDER_DEPTH);
  localparam int COUNT_W = $clog2(ORDER_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Accepted completions in merge order
  // ---------------------------------------------------------------------------
  hd_cpl_t               order       [ORDER_DEPTH];
  logic    [ORDER_W-1:0] order_write;
  logic    [ORDER_W-1:0] order_read;
  logic    [COUNT_W-1:0] outstanding;
  logic                  accept;
  hd_cpl_t               accepted;
  hd_cpl_t               expected;

  assign accept   = |(cpl_valid & cpl_ready);
  assign expected = order[order_read];

  always_comb begin
    accepted = '0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (cpl_valid[engine] && cpl_ready[engine]) begin
        accepted = accepted | cpl_data[engine];
      end
    end
  end

  // The pop of a cycle shows as stat_completion in the next
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_write <= '0;
      order_read  <= '0;
      outstanding <= '0;
    end else begin
      if (accept) begin
        order[order_write] <= accepted;
        order_write <= (32'(order_write) == ORDER_DEPTH - 1) ? '0 : order_write + 1'b1;
      end
      if (stat_completion && outstanding != '0) begin
        order_read <= (32'(order_read) == ORDER_DEPTH - 1) ? '0 : order_read + 1'b1;
      end
      outstanding <= outstanding + COUNT_W'(accept)
          - COUNT_W'(stat_completion && outstanding != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Expected outcome
  // ---------------------------------------------------------------------------
  logic         released_last;
  hd_release_t  released_rel;
  hd_release_t  expected_rel;
  hd_cell_ref_t expected_ref;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released_last <= 1'b0;
    end else begin
      released_last <= release_valid && release_ready;
    end
  end

  always_ff @(posedge clk) begin
    released_rel <= release_rel;
  end

  assign expected_rel = '{
          handle: expected.handle,
          verdict: expected.verdict,
          strip: expected.strip
      };
  assign expected_ref = '{engine: expected.engine, cell_index: expected.cell_index};

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_pop_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) stat_completion |-> outstanding != '0)
  else $error("completion left that was never accepted");

  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(outstanding) <= MERGE_DEPTH)
  else $error("%0d completions held, more than the merge depth", outstanding);

  a_release_pops :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid && release_ready |=> stat_completion)
  else $error("release taken without a completion leaving");

  a_release_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_completion |-> released_last == expected.has_frame
      && (!expected.has_frame || released_rel == expected_rel))
  else $error("release out of merge order, handle %0d expected", expected.handle);

  a_reference :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_completion |-> ref_valid == (!expected.readback && expected.kind != TASK_RELEASE)
      && (!ref_valid || ref_cell == expected_ref))
  else $error("reference return does not match the completion that left");

  a_control :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_completion |-> ctl_valid == (!expected.readback &&
      !(expected.kind inside {TASK_PACKET, TASK_RELEASE}))
      && (!ctl_valid || (ctl_done.kind == expected.kind && ctl_done.found
      && ctl_done.tag == expected.handle && ctl_done.flow_active == expected.flow_active
      && ctl_done.ret == expected.ret)))
  else $error("control outcome does not match the completion that left");

  a_expiry :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_completion |-> expire_valid == (!expected.readback && expected.kind == TASK_EXPIRY
      && !expected.flow_active) && (!expire_valid
      || (expire_engine == expected.engine && expire_cell == expected.cell_index)))
  else $error("expiry outcome does not match the completion that left");

  a_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_completion |-> job_valid == (!expected.readback && expected.kind == TASK_RELEASE)
      && (!job_valid || (job_engine == expected.engine && job_cell == expected.cell_index)))
  else $error("job end does not match the completion that left");

  a_outputs_follow_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_valid || ctl_valid || expire_valid || job_valid |-> stat_completion)
  else $error("outcome without a completion leaving");

endmodule

bind hd_bind_cpl hd_bind_cpl_fv_chk #(
    .MERGE_DEPTH(MERGE_DEPTH)
) u_fv_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cpl_valid      (cpl_valid),
    .cpl_ready      (cpl_ready),
    .cpl_data       (cpl_data),
    .release_valid  (release_valid),
    .release_ready  (release_ready),
    .release_rel    (release_rel),
    .ref_valid      (ref_valid),
    .ref_cell       (ref_cell),
    .ctl_valid      (ctl_valid),
    .ctl_done       (ctl_done),
    .expire_valid   (expire_valid),
    .expire_engine  (expire_engine),
    .expire_cell    (expire_cell),
    .job_valid      (job_valid),
    .job_engine     (job_engine),
    .job_cell       (job_cell),
    .stat_completion(stat_completion)
);
