// =============================================================================
// hd_cmgr_chk.sv: handshake and directory assertions for hd_cmgr
// =============================================================================

module hd_cmgr_chk
  import hd_pkg::*;
#(
    parameter int ENGINE_COUNT = ENGINES,
    parameter int CELL_COUNT = CELLS,
    localparam int ENTRY_COUNT = ENGINE_COUNT * CELL_COUNT,
    localparam int ENGINE_BITS = $clog2(ENGINE_COUNT),
    localparam int CELL_BITS = $clog2(CELL_COUNT),
    localparam int INDEX_W = $clog2(ENTRY_COUNT),
    localparam int ENGINE_LOAD_W = $clog2(CELL_COUNT * REF_CAP + 1),
    localparam int RING_SLOT_W = $clog2(REF_CAP),
    localparam int QUEUED_W = $clog2(REF_CAP * (1 << (LEN_W - $clog2(PAGE_BYTES))) + 1)
) (
    input logic                                              clk,
    input logic                                              rst_n,
    // Ports
    input logic                                              lookup_valid,
    input logic                                              lookup_ready,
    input hd_lookup_t                                        lookup_req,
    input logic                                              control_valid,
    input logic                                              control_ready,
    input hd_lookup_t                                        control_req,
    input logic                                              task_valid,
    input logic        [    ENGINE_W-1:0]                    task_engine,
    input logic                                              ctx_req_valid,
    input logic                                              ctx_req_ready,
    input hd_ctx_req_t                                       ctx_req_req,
    input logic                                              drop_valid,
    input logic                                              drop_ready,
    input hd_release_t                                       drop_rel,
    input logic                                              wb_cmd_valid,
    input logic                                              wb_cmd_ready,
    input hd_wb_cmd_t                                        wb_cmd_cmd,
    input logic                                              idle,
    // Pipeline
    input logic                                              accept,
    input logic                                              stage_resolve,
    input logic                                              stage_commit,
    input logic                                              hit,
    input logic        [ ENTRY_COUNT-1:0]                    hit_cell,
    input logic                                              place_found,
    input logic                                              commit_alloc,
    input logic                                              commit_join,
    input logic                                              commit_drop,
    input logic                                              commit_bounce,
    input logic        [ ENTRY_COUNT-1:0]                    commit_cell,
    input logic                                              commit_at_cap,
    input logic                                              commit_released,
    input logic        [       KEY_W-1:0]                    decide_key,
    input logic                                              ctx_push,
    input logic                                              ctx_queue_ready,
    input logic                                              drop_push,
    input logic                                              drop_queue_ready,
    // Directory
    input logic                                              release_valid,
    input logic        [     INDEX_W-1:0]                    release_index,
    input logic                                              done_valid,
    input logic        [     INDEX_W-1:0]                    done_index,
    input logic        [       GEN_W-1:0]                    done_gen,
    input logic        [ ENTRY_COUNT-1:0]                    occupied,
    input logic        [ ENTRY_COUNT-1:0][        REF_W-1:0] count,
    input logic        [ ENTRY_COUNT-1:0][        GEN_W-1:0] gen,
    input logic        [ ENTRY_COUNT-1:0]                    wb_busy,
    input logic        [ ENTRY_COUNT-1:0]                    changed,
    input logic        [ ENTRY_COUNT-1:0]                    done_held,
    input logic        [ ENTRY_COUNT-1:0]                    pinned,
    input logic        [ ENTRY_COUNT-1:0]                    writeback_request,
    input logic        [ ENTRY_COUNT-1:0]                    writeback_pending,
    input logic                                              held_valid,
    input logic        [     INDEX_W-1:0]                    held_index,
    input logic        [ENGINE_COUNT-1:0][ENGINE_LOAD_W-1:0] load,
    input logic        [       INDEX_W:0]                    free_cells,
    input logic        [             1:0]                    removed,
    input logic        [       KEY_W-1:0]                    cell_key         [ENTRY_COUNT],
    // Queued pages
    input logic        [ ENTRY_COUNT-1:0][  RING_SLOT_W-1:0] ring_head,
    input logic        [ ENTRY_COUNT-1:0][  RING_SLOT_W-1:0] ring_tail,
    input logic        [ ENTRY_COUNT-1:0][     QUEUED_W-1:0] queued,
    input logic                                              drain_valid,
    input logic        [     INDEX_W-1:0]                    drain_index
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // -----------------------------------------------------------------------------
  // Handshakes
  // -----------------------------------------------------------------------------
  a_lookup_hold :
  assert property (lookup_valid && !lookup_ready |=> lookup_valid && $stable(lookup_req));
  a_control_hold :
  assert property (control_valid && !control_ready |=> control_valid && $stable(control_req));
  a_ctx_req_hold :
  assert property (ctx_req_valid && !ctx_req_ready |=> ctx_req_valid && $stable(ctx_req_req));
  a_drop_hold :
  assert property (drop_valid && !drop_ready |=> drop_valid && $stable(drop_rel));
  a_wb_cmd_hold :
  assert property (wb_cmd_valid && !wb_cmd_ready |=> wb_cmd_valid && $stable(wb_cmd_cmd));

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !lookup_ready && !control_ready);

  a_one_lookup_per_two_cycles :
  assert property (accept |=> !accept);

  // -----------------------------------------------------------------------------
  // Queues and dispatch
  // -----------------------------------------------------------------------------
  a_ctx_queue_room :
  assert property (ctx_push |-> ctx_queue_ready);
  a_drop_queue_room :
  assert property (drop_push |-> drop_queue_ready);
  a_task_engine :
  assert property (task_valid |-> task_engine < ENGINE_W'(ENGINE_COUNT));
  logic [INDEX_W-1:0] wb_cmd_index;

  assign wb_cmd_index = {wb_cmd_cmd.engine[ENGINE_BITS-1:0], wb_cmd_cmd.cell_index[CELL_BITS-1:0]};

  a_drop_verdict :
  assert property (drop_valid |-> drop_rel.verdict == VERDICT_DROP);
  a_wb_cmd_cell :
  assert property (wb_cmd_valid |-> occupied[wb_cmd_index] && wb_busy[wb_cmd_index]);

  // -----------------------------------------------------------------------------
  // Resolve and commit
  // -----------------------------------------------------------------------------
  logic key_resident;

  always_comb begin
    key_resident = 1'b0;
    for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
      key_resident |= occupied[entry] && (cell_key[entry] == decide_key);
    end
  end

  a_one_match :
  assert property (stage_resolve |-> $onehot0(hit_cell));
  a_free_cell_found :
  assert property (stage_resolve && !hit |-> place_found);
  a_commit_one_cell :
  assert property (stage_commit |-> $onehot(
      commit_cell
  ) && $onehot(
      {commit_alloc, commit_join, commit_drop, commit_bounce}
  ));
  a_alloc_free_cell :
  assert property (stage_commit && commit_alloc |-> !(|(commit_cell & occupied)));
  a_alloc_new_key :
  assert property (stage_commit && commit_alloc |-> !key_resident);
  logic [REF_W-1:0] commit_count;

  always_comb begin
    commit_count = '0;
    for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
      commit_count |= commit_cell[entry] ? count[entry] : '0;
    end
  end

  a_cap_at_commit :
  assert property (stage_commit && !commit_alloc |-> commit_at_cap
      == ((commit_count - REF_W'(commit_released)) >= REF_W'(REF_CAP)));
  a_join_resident :
  assert property (stage_commit && !commit_alloc |-> |(commit_cell & occupied));

  // -----------------------------------------------------------------------------
  // Directory
  // -----------------------------------------------------------------------------
  a_release_held :
  assert property (release_valid |-> count[release_index] != '0);
  a_done_expected :
  assert property (done_valid |-> wb_busy[done_index] && !writeback_pending[done_index]
      && !(held_valid && held_index == done_index));
  a_request_once :
  assert property (!(|(writeback_request & writeback_pending))
      && !(held_valid && writeback_request[held_index]));
  a_done_generation :
  assert property (done_valid && !changed[done_index] |-> gen[done_index] == done_gen);

  for (genvar entry = 0; entry < ENTRY_COUNT; entry++) begin : g_entry
    a_count_cap :
    assert property (count[entry] <= REF_W'(REF_CAP));
    a_free_count_zero :
    assert property (!occupied[entry] |-> count[entry] == '0);
    a_drain_busy :
    assert property (occupied[entry] && count[entry] == '0 |-> wb_busy[entry] || pinned[entry]);
    a_held_drained :
    assert property (done_held[entry] |-> occupied[entry] && count[entry] == '0 && wb_busy[entry]
        && !(done_valid && done_index == INDEX_W'(entry)));
  end

  // A cell's ring holds exactly its references, and a cell without references
  // holds no pages once its last return has been subtracted
  for (genvar entry = 0; entry < ENTRY_COUNT; entry++) begin : g_pages
    a_ring_count :
    assert property (RING_SLOT_W'(ring_tail[entry] - ring_head[entry])
        == RING_SLOT_W'(count[entry]));
    a_pages_drained :
    assert property (count[entry] == '0 && !(drain_valid && drain_index == INDEX_W'(entry))
        |-> queued[entry] == '0);
  end

  for (genvar engine = 0; engine < ENGINE_COUNT; engine++) begin : g_engine
    logic [ENGINE_LOAD_W-1:0] sum;

    always_comb begin
      sum = '0;
      for (int entry = 0; entry < CELL_COUNT; entry++) begin
        sum += ENGINE_LOAD_W'(count[engine*CELL_COUNT+entry]);
      end
    end

    a_load_sum :
    assert property (load[engine] == sum);
  end

  logic [INDEX_W:0] free_sum;

  always_comb begin
    free_sum = '0;
    for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
      free_sum += (INDEX_W + 1)'(!occupied[entry]);
    end
  end

  a_held_one :
  assert property ($onehot0(done_held));
  a_free_cells :
  assert property (free_cells + (INDEX_W + 1)'(removed) == free_sum);
  a_idle_empty :
  assert property (idle |-> free_sum == (INDEX_W + 1)'(ENTRY_COUNT));

endmodule

bind hd_cmgr hd_cmgr_chk #(
    .ENGINE_COUNT(ENGINE_COUNT),
    .CELL_COUNT  (CELL_COUNT)
) u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .lookup_valid     (lookup.valid),
    .lookup_ready     (lookup.ready),
    .lookup_req       (lookup.req),
    .control_valid    (control.valid),
    .control_ready    (control.ready),
    .control_req      (control.req),
    .task_valid       (task_out.valid),
    .task_engine      (task_out.task_entry.engine),
    .ctx_req_valid    (ctx_req.valid),
    .ctx_req_ready    (ctx_req.ready),
    .ctx_req_req      (ctx_req.req),
    .drop_valid       (drop_out.valid),
    .drop_ready       (drop_out.ready),
    .drop_rel         (drop_out.rel),
    .wb_cmd_valid     (wb_cmd.valid),
    .wb_cmd_ready     (wb_cmd.ready),
    .wb_cmd_cmd       (wb_cmd.cmd),
    .idle             (idle),
    .accept           (accept),
    .stage_resolve    (stage_resolve),
    .stage_commit     (stage_commit),
    .hit              (hit),
    .hit_cell         (hit_cell),
    .place_found      (place_found),
    .commit_alloc     (commit_alloc),
    .commit_join      (commit_join),
    .commit_drop      (commit_drop),
    .commit_bounce    (commit_bounce),
    .commit_cell      (commit_cell),
    .commit_at_cap    (commit_at_cap),
    .commit_released  (commit_released),
    .decide_key       (decide_req.key),
    .ctx_push         (ctx_push),
    .ctx_queue_ready  (ctx_queue_ready),
    .drop_push        (drop_push),
    .drop_queue_ready (drop_queue_ready),
    .release_valid    (release_valid),
    .release_index    (release_index),
    .done_valid       (done_valid),
    .done_index       (done_index),
    .done_gen         (done_gen),
    .occupied         (occupied),
    .count            (count),
    .gen              (gen),
    .wb_busy          (u_dir.wb_busy),
    .changed          (u_dir.changed),
    .done_held        (u_dir.done_held),
    .pinned           (pinned),
    .writeback_request(writeback_request),
    .writeback_pending(writeback_pending),
    .held_valid       (u_wbq.held_valid),
    .held_index       (u_wbq.held_index),
    .load             (load),
    .free_cells       (free_cells),
    .removed          (u_dir.removed),
    .cell_key         (u_cam.cell_key),
    .ring_head        (u_pages.head),
    .ring_tail        (u_pages.tail),
    .queued           (queued),
    .drain_valid      (u_pages.drain_valid),
    .drain_index      (u_pages.drain_index)
);
