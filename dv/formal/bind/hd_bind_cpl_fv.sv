// =============================================================================
// hd_bind_cpl_fv.sv: completion merge proof harness
// =============================================================================

// One accepted completion, chosen by the solver, is followed from its merge
// to its release, reference return and control outcome. A proof for an
// arbitrary completion holds for every completion.
module hd_bind_cpl_fv
  import hd_pkg::*;
#(
    parameter int MERGE_DEPTH = 2
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic    [ ENGINES-1:0] cpl_valid,
    input hd_cpl_t [ ENGINES-1:0] cpl_data,
    input logic                   release_ready,
    input logic                   watch_pick,
    input logic    [ENGINE_W-1:0] watch_engine
);

  localparam int COUNT_W = $clog2(MERGE_DEPTH + 3) + 1;
  localparam int PASS_W = $clog2(ENGINES + 1);

  logic         [ ENGINES-1:0] cpl_ready;
  logic                        release_valid;
  hd_release_t                 release_rel;
  logic                        ref_valid;
  hd_cell_ref_t                ref_cell;
  logic                        ctl_valid;
  hd_ctl_done_t                ctl_done;
  logic                        expire_valid;
  logic         [ENGINE_W-1:0] expire_engine;
  logic         [  CELL_W-1:0] expire_cell;
  logic                        job_valid;
  logic         [ENGINE_W-1:0] job_engine;
  logic         [  CELL_W-1:0] job_cell;
  logic                        stat_completion;

  hd_bind_cpl #(
      .MERGE_DEPTH(MERGE_DEPTH)
  ) u_dut (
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

  // ---------------------------------------------------------------------------
  // Interface rules
  // ---------------------------------------------------------------------------
  // The initial value marks the first state of every trace
  /* verilator lint_off PROCASSINIT */
  logic first_cycle = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge clk) !first_cycle || !rst_n);

  logic    [ENGINE_W-1:0] watch_engine_last;
  logic    [ ENGINES-1:0] stalled;
  hd_cpl_t [ ENGINES-1:0] stalled_data;

  always_ff @(posedge clk) begin
    watch_engine_last <= watch_engine;
    stalled_data      <= cpl_data;
    if (!rst_n) begin
      stalled <= '0;
    end else begin
      stalled <= cpl_valid & ~cpl_ready;
    end
  end

  m_watch_fixed :
  assume property (@(posedge clk) first_cycle || watch_engine == watch_engine_last);

  m_watch_engine :
  assume property (@(posedge clk) 32'(watch_engine) < ENGINES);

  // An engine holds its completion until it is taken, and names itself
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    m_valid_held :
    assume property (@(posedge clk) !stalled[engine] || cpl_valid[engine]);

    m_data_stable :
    assume property (@(posedge clk) !stalled[engine] || cpl_data[engine] == stalled_data[engine]);

    m_engine_named :
    assume property (@(posedge clk) !cpl_valid[engine]
        || cpl_data[engine].engine == ENGINE_W'(engine));
  end

  // ---------------------------------------------------------------------------
  // Accepted and popped completions
  // ---------------------------------------------------------------------------
  logic                      accept;
  hd_cpl_t                   accepted;
  logic        [COUNT_W-1:0] accepted_count;
  logic        [COUNT_W-1:0] popped_count;
  logic        [COUNT_W-1:0] outstanding;
  logic                      released_last;
  hd_release_t               released_rel;

  assign accept = |(cpl_valid & cpl_ready);
  assign outstanding = accepted_count - popped_count;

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
      accepted_count <= '0;
      popped_count   <= '0;
      released_last  <= 1'b0;
    end else begin
      accepted_count <= accepted_count + COUNT_W'(accept);
      popped_count   <= popped_count + COUNT_W'(stat_completion);
      released_last  <= release_valid && release_ready;
    end
  end

  always_ff @(posedge clk) begin
    released_rel <= release_rel;
  end

  // ---------------------------------------------------------------------------
  // Watched completion
  // ---------------------------------------------------------------------------
  logic                  watch_armed;
  logic                  watch_left;
  hd_cpl_t               watched;
  logic    [COUNT_W-1:0] watch_place;
  logic                  watch_out;

  // The watched completion left in the cycle before this one
  assign watch_out = watch_armed && !watch_left && stat_completion && popped_count == watch_place;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_armed <= 1'b0;
      watch_left  <= 1'b0;
    end else begin
      if (accept && watch_pick && !watch_armed) begin
        watch_armed <= 1'b1;
      end
      if (watch_out) begin
        watch_left <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept && watch_pick && !watch_armed) begin
      watched     <= accepted;
      watch_place <= accepted_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  hd_release_t  watched_rel;
  hd_cell_ref_t watched_ref;

  assign watched_rel = '{handle: watched.handle, verdict: watched.verdict, strip: watched.strip};
  assign watched_ref = '{engine: watched.engine, cell_index: watched.cell_index};

  // Each completion leaves once, in merge order, with its own release
  a_pop_accepted :
  assert property (@(posedge clk) !rst_n || !stat_completion || outstanding != '0);

  a_depth :
  assert property (@(posedge clk) !rst_n || outstanding <= COUNT_W'(MERGE_DEPTH));

  a_release_pops :
  assert property (@(posedge clk) !rst_n || !released_last || stat_completion);

  a_release_order :
  assert property (@(posedge clk) !rst_n || !watch_out || (released_last == watched.has_frame
      && (!watched.has_frame || released_rel == watched_rel)));

  // R8: the reference follows its release, once and for its own cell
  a_reference :
  assert property (@(posedge clk) !rst_n || !watch_out || (ref_valid == (!watched.readback
      && watched.kind != TASK_RELEASE) && (!ref_valid || ref_cell == watched_ref)));

  a_control :
  assert property (@(posedge clk) !rst_n || !watch_out
      || (ctl_valid == (!watched.readback && !(watched.kind inside {TASK_PACKET, TASK_RELEASE}))
      && (!ctl_valid || (ctl_done.kind == watched.kind && ctl_done.found
      && ctl_done.tag == watched.handle && ctl_done.flow_active == watched.flow_active
      && ctl_done.ret == watched.ret))));

  a_expiry :
  assert property (@(posedge clk) !rst_n || !watch_out
      || (expire_valid == (!watched.readback && watched.kind == TASK_EXPIRY
      && !watched.flow_active) && (!expire_valid
      || (expire_engine == watched.engine && expire_cell == watched.cell_index))));

  // A RELEASE completion ends a job of the write-back, for its own cell
  a_job :
  assert property (@(posedge clk) !rst_n || !watch_out
      || (job_valid == (!watched.readback && watched.kind == TASK_RELEASE)
      && (!job_valid || (job_engine == watched.engine && job_cell == watched.cell_index))));

  a_outputs_follow_pop :
  assert property (@(posedge clk) !rst_n || stat_completion || (!ref_valid && !ctl_valid
      && !expire_valid && !job_valid));

  // Round robin: a waiting engine is passed over fewer than ENGINES times
  logic              watch_waiting;
  logic [PASS_W-1:0] passed_over;

  assign watch_waiting = cpl_valid[watch_engine] && !cpl_ready[watch_engine];

  always_ff @(posedge clk) begin
    if (!rst_n || !watch_waiting) begin
      passed_over <= '0;
    end else if (accept) begin
      passed_over <= passed_over + 1'b1;
    end
  end

  a_fair :
  assert property (@(posedge clk) !rst_n || passed_over < PASS_W'(ENGINES));

  // ---------------------------------------------------------------------------
  // Invariants for induction
  // ---------------------------------------------------------------------------
  localparam int POINTER_W = (MERGE_DEPTH > 1) ? $clog2(MERGE_DEPTH) : 1;
  localparam int FIFO_COUNT_W = $clog2(MERGE_DEPTH + 1);

  // Pointers wrap at a power of two, so slot arithmetic needs no modulo
  if (MERGE_DEPTH != (1 << POINTER_W) || MERGE_DEPTH < 2) begin : g_depth_check
    $error("the harness takes a merge depth that is a power of two");
  end

  logic [FIFO_COUNT_W-1:0] queued;
  logic [     COUNT_W-1:0] watch_ahead;
  logic [   POINTER_W-1:0] watch_slot;
  logic [     ENGINES-1:0] mask;
  logic [      PASS_W-1:0] reachable;

  assign queued = u_dut.u_order.count;
  assign watch_ahead = watch_place - popped_count - COUNT_W'(stat_completion);
  assign watch_slot = u_dut.u_order.read_pointer + POINTER_W'(watch_ahead);
  assign mask = u_dut.u_arb.above_mask;

  // Requesters that the arbiter may still grant ahead of the watched engine
  always_comb begin
    reachable = '0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (engine != 32'(watch_engine) && (mask[watch_engine] ? (mask[engine]
          && engine < 32'(watch_engine)) : (mask[engine] || engine < 32'(watch_engine)))) begin
        reachable = reachable + 1'b1;
      end
    end
  end

  h_outstanding :
  assert property (@(posedge clk) !rst_n
      || outstanding == COUNT_W'(queued) + COUNT_W'(stat_completion));

  h_fifo_flags :
  assert property (@(posedge clk) !rst_n || (32'(queued) <= MERGE_DEPTH
      && u_dut.u_order.in_ready == (32'(queued) != MERGE_DEPTH)
      && u_dut.u_order.out_valid == (queued != '0)
      && u_dut.u_order.write_pointer == u_dut.u_order.read_pointer + POINTER_W'(queued)));

  h_watched_queued :
  assert property (@(posedge clk) !rst_n || !watch_armed || watch_left || watch_out
      || (watch_ahead < COUNT_W'(queued) && u_dut.u_order.storage[watch_slot] == watched));

  h_mask_suffix :
  assert property (@(posedge clk) !rst_n || ((~mask) & (~mask + 1'b1)) == '0);

  h_passed_over :
  assert property (@(posedge clk) !rst_n || !watch_waiting
      || (PASS_W + 1)'(passed_over) + (PASS_W + 1)'(reachable) <= (PASS_W + 1)'(ENGINES - 1));

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  c_full :
  cover property (@(posedge clk) rst_n && outstanding == COUNT_W'(MERGE_DEPTH));

  c_watched_frame :
  cover property (@(posedge clk) rst_n && watch_out && watched.has_frame && watch_place != '0);

  c_watched_control :
  cover property (@(posedge clk) rst_n && watch_out && ctl_valid);

  c_passed_over :
  cover property (@(posedge clk) rst_n && watch_waiting && passed_over == PASS_W'(ENGINES - 1));

endmodule
