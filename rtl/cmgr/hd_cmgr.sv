// =============================================================================
// hd_cmgr.sv: context manager, guard directory and dispatch
// =============================================================================

// A lookup is accepted at most every other cycle and takes four stages:
// compare and combine (the two halves of the match stage), resolve and commit.
// Each pair of stages holds one lookup, so resolve and commit never see two.
module hd_cmgr
  import hd_pkg::*;
#(
    parameter  int ENGINE_COUNT = ENGINES,
    parameter  int CELL_COUNT   = CELLS,
    localparam int ENTRY_COUNT  = ENGINE_COUNT * CELL_COUNT,
    localparam int ENGINE_BITS  = $clog2(ENGINE_COUNT),
    localparam int CELL_BITS    = $clog2(CELL_COUNT)
) (
    input  logic    clk,
    input  logic    rst_n,
    // Only the pause bit concerns the directory
    /* verilator lint_off UNUSEDSIGNAL */
    input  hd_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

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

    // The share is an eighth, so the low three bits are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [PAGE_W:0] pages_free,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic idle,
    output logic stat_lookup,
    output logic stat_cell_hit,
    output logic stat_cell_miss,
    output logic stat_ref_cap_drop,
    output logic stat_page_limit_drop
);

  localparam int INDEX_W = $clog2(ENTRY_COUNT);
  localparam int ENGINE_LOAD_W = $clog2(CELL_COUNT * REF_CAP + 1);
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int CREDIT_W = QUEUE_COUNT_W + 1;
  localparam int FRAME_PAGES_W = LEN_W - $clog2(PAGE_BYTES) + 1;
  localparam int QUEUED_W = $clog2(REF_CAP * (1 << (FRAME_PAGES_W - 1)) + 1);
  localparam int SHARE_SHIFT = 3;
  localparam int LIMIT_W = PAGE_W + 1 - SHARE_SHIFT;

  if (CELL_COUNT != (1 << CELL_BITS)) begin : g_cells_check
    $error("the cell index is the low bits of the directory index");
  end

  if (ENGINE_COUNT < 2 || ENGINE_COUNT > ENGINES || CELL_COUNT < 2 || CELL_COUNT > CELLS) begin : g_size_check
    $error("the engine and cell fields of the interfaces set the largest size");
  end

  // -----------------------------------------------------------------------------
  // Input registers
  // -----------------------------------------------------------------------------
  logic               release_valid;
  logic [INDEX_W-1:0] release_index;
  logic               done_valid;
  logic [INDEX_W-1:0] done_index;
  logic [  GEN_W-1:0] done_gen;
  logic               loaded_valid;
  logic [INDEX_W-1:0] loaded_index;
  logic [LIMIT_W-1:0] page_limit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_valid <= 1'b0;
      done_valid    <= 1'b0;
      loaded_valid  <= 1'b0;
    end else begin
      release_valid <= ref_in.valid;
      done_valid    <= wb_done.valid;
      loaded_valid  <= ctx_dlv.valid;
    end
  end

  always_ff @(posedge clk) begin
    release_index <= {
      ref_in.ref_cell.engine[ENGINE_BITS-1:0], ref_in.ref_cell.cell_index[CELL_BITS-1:0]
    };
    done_index <= {wb_done.done.engine[ENGINE_BITS-1:0], wb_done.done.cell_index[CELL_BITS-1:0]};
    done_gen <= wb_done.done.gen;
    loaded_index <= {ctx_dlv.dlv.engine[ENGINE_BITS-1:0], ctx_dlv.dlv.cell_index[CELL_BITS-1:0]};
    page_limit <= pages_free[PAGE_W:SHARE_SHIFT];
  end

  // -----------------------------------------------------------------------------
  // Declarations shared by the stages
  // -----------------------------------------------------------------------------
  logic                                               stage_compare;
  logic                                               stage_combine;
  logic                                               stage_resolve;
  logic                                               stage_commit;
  hd_lookup_t                                         search_req;
  logic                                               search_control;
  logic                                               search_same_prior;
  hd_lookup_t                                         decide_req;
  logic                                               decide_control;
  logic                                               decide_same_prior;
  logic        [FRAME_PAGES_W-1:0]                    search_pages;
  logic        [FRAME_PAGES_W-1:0]                    decide_pages;
  logic        [      LIMIT_W-1:0]                    decide_room;
  logic                                               decide_no_room;
  logic        [FRAME_PAGES_W-1:0]                    frame_pages;
  logic        [  ENTRY_COUNT-1:0][     QUEUED_W-1:0] queued;

  logic                                               commit_hit;
  logic                                               commit_reread_due;
  logic                                               commit_full;
  logic                                               commit_over;
  logic                                               commit_join;
  logic                                               commit_alloc;
  logic                                               commit_drop;
  logic                                               commit_bounce;
  logic                                               commit_reread;
  logic                                               commit_mark;
  logic        [  ENTRY_COUNT-1:0]                    commit_cell;
  logic        [      INDEX_W-1:0]                    commit_index;

  logic        [  ENTRY_COUNT-1:0]                    match;
  logic        [  ENTRY_COUNT-1:0]                    occupied;
  logic        [  ENTRY_COUNT-1:0][        REF_W-1:0] count;
  logic        [  ENTRY_COUNT-1:0][        GEN_W-1:0] gen;
  logic        [  ENTRY_COUNT-1:0]                    reread_mark;
  logic        [  ENTRY_COUNT-1:0]                    writeback_request;
  logic        [  ENTRY_COUNT-1:0]                    writeback_pending;
  logic        [  ENTRY_COUNT-1:0]                    writeback_taken;
  logic        [ ENGINE_COUNT-1:0][ENGINE_LOAD_W-1:0] load;
  logic        [        INDEX_W:0]                    free_cells;
  logic        [  ENTRY_COUNT-1:0]                    pinned;

  logic                                               hold_valid;
  logic                                               hold_armed;
  hd_lookup_t                                         hold_req;
  logic        [      INDEX_W-1:0]                    hold_index;

  logic                                               ctx_push;
  logic                                               ctx_queue_ready;
  logic        [QUEUE_COUNT_W-1:0]                    ctx_queue_count;
  hd_ctx_req_t                                        ctx_entry;
  logic                                               drop_push;
  logic                                               drop_queue_ready;
  logic        [QUEUE_COUNT_W-1:0]                    drop_queue_count;
  hd_release_t                                        drop_entry;

  // -----------------------------------------------------------------------------
  // Admission
  // -----------------------------------------------------------------------------
  // Every accepted lookup reserves an entry in both output queues and a free
  // cell until it commits, so no stage ever waits for an output.
  logic                                               slot_free;
  logic        [     CREDIT_W-1:0]                    in_flight;
  logic                                               control_in_flight;
  logic                                               credit_ok;
  logic                                               admit;
  logic                                               hold_go;
  logic                                               take_hold;
  logic                                               take_control;
  logic                                               take_packet;
  logic                                               accept;

  assign in_flight = CREDIT_W'(stage_compare) + CREDIT_W'(stage_combine)
      + CREDIT_W'(stage_resolve) + CREDIT_W'(stage_commit);
  assign control_in_flight = ((stage_compare || stage_combine) && search_control)
      || ((stage_resolve || stage_commit) && decide_control);
  assign credit_ok = (CREDIT_W'(ctx_queue_count) + in_flight < CREDIT_W'(QUEUE_DEPTH))
      && (CREDIT_W'(drop_queue_count) + in_flight < CREDIT_W'(QUEUE_DEPTH))
      && ((INDEX_W + 1)'(in_flight) < free_cells);

  assign admit = rst_n && !cfg.pause && slot_free && credit_ok;
  assign hold_go = hold_valid && hold_armed;

  // Control tasks first: a held one, then the control input, then packets
  assign control.ready = admit && !hold_valid && !control_in_flight;
  assign lookup.ready = admit && !hold_go && !(control.valid && control.ready);

  assign take_hold = admit && hold_go;
  assign take_control = control.valid && control.ready;
  assign take_packet = lookup.valid && lookup.ready;
  assign accept = take_hold || take_control || take_packet;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_free     <= 1'b1;
      stage_compare <= 1'b0;
      stage_combine <= 1'b0;
      stage_resolve <= 1'b0;
      stage_commit  <= 1'b0;
    end else begin
      slot_free     <= !accept;
      stage_compare <= accept;
      stage_combine <= stage_compare;
      stage_resolve <= stage_combine;
      stage_commit  <= stage_resolve;
    end
  end

  // -----------------------------------------------------------------------------
  // Match stage
  // -----------------------------------------------------------------------------
  // A lookup still in resolve or commit during the compare may allocate a cell
  // for the same key after the compare has read the keys, so the two keys are
  // compared here and the allocation is forwarded in resolve.
  always_ff @(posedge clk) begin
    if (accept) begin
      search_control <= take_hold || take_control;
      if (take_hold) begin
        search_req <= hold_req;
      end else if (take_control) begin
        search_req <= control.req;
      end else begin
        search_req <= lookup.req;
      end
    end
    if (stage_compare) begin
      search_same_prior <= (stage_resolve || stage_commit) && (search_req.key == decide_req.key);
      search_pages      <= search_control ? '0 : frame_pages;
    end
    if (stage_combine) begin
      decide_req        <= search_req;
      decide_control    <= search_control;
      decide_same_prior <= search_same_prior;
      decide_pages      <= search_pages;
      decide_room       <= page_limit - LIMIT_W'(search_pages);
      decide_no_room    <= LIMIT_W'(search_pages) > page_limit;
    end
  end

  hd_cmgr_cam #(
      .ENTRY_COUNT(ENTRY_COUNT)
  ) u_cam (
      .clk           (clk),
      .write_valid   (stage_commit && commit_alloc),
      .write_cell    (commit_cell),
      .write_key     (decide_req.key),
      .search_compare(stage_compare),
      .search_combine(stage_combine),
      .search_key    (search_req.key),
      .occupied      (occupied),
      .match         (match)
  );

  // -----------------------------------------------------------------------------
  // Resolve stage
  // -----------------------------------------------------------------------------
  // The resolve stage reads the directory after the prior lookup's commit.
  // Cells removed since the compare are masked out; a matched cell is pinned
  // from here until its commit, so it can't leave in between.
  logic [ENTRY_COUNT-1:0] hit_cell;
  logic                   hit;
  logic [    INDEX_W-1:0] hit_index;
  logic                   hit_mark;
  logic [      REF_W-1:0] hit_count;
  logic [   QUEUED_W-1:0] hit_queued;
  logic                   hit_over;
  logic                   hit_released;
  logic                   is_packet;
  logic                   handshake;
  logic                   place_found;
  logic [    INDEX_W-1:0] place_index;
  logic [ENTRY_COUNT-1:0] place_cell;

  assign hit_cell = (match & occupied) | ((decide_same_prior && commit_alloc) ? commit_cell : '0);
  assign hit = |hit_cell;

  always_comb begin
    hit_index  = '0;
    hit_mark   = 1'b0;
    hit_count  = '0;
    hit_queued = '0;
    for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
      hit_index |= hit_cell[entry] ? INDEX_W'(entry) : '0;
      hit_mark |= hit_cell[entry] && reread_mark[entry];
      hit_count |= hit_cell[entry] ? count[entry] : '0;
      hit_queued |= hit_cell[entry] ? queued[entry] : '0;
    end
  end

  // Page limit: a frame may join a cell that holds no pages, and otherwise
  // only while the cell's pages stay within the share of the free pages
  assign hit_over = is_packet && (hit_queued != '0)
      && (decide_no_room || (hit_queued > QUEUED_W'(decide_room)));

  assign hit_released = release_valid && (release_index == hit_index);
  assign is_packet = decide_req.kind == TASK_PACKET;
  assign handshake = decide_req.is_tcp && decide_req.tcp_flags[TCP_SYN];

  hd_cmgr_place #(
      .ENGINE_COUNT(ENGINE_COUNT),
      .CELL_COUNT  (CELL_COUNT)
  ) u_place (
      .load       (load),
      .free       (~occupied),
      .found      (place_found),
      .index      (place_index),
      .cell_onehot(place_cell)
  );

  always_ff @(posedge clk) begin
    if (stage_resolve) begin
      commit_hit        <= hit;
      commit_alloc      <= !hit;
      commit_reread_due <= hit_mark && is_packet && !handshake;
      commit_full       <= (hit_count - REF_W'(hit_released)) >= REF_W'(REF_CAP);
      commit_over       <= hit_over;
      commit_mark       <= is_packet && handshake;
      commit_cell       <= hit ? hit_cell : place_cell;
      commit_index      <= hit ? hit_index : place_index;
    end
  end

  // -----------------------------------------------------------------------------
  // Commit stage
  // -----------------------------------------------------------------------------
  // The cap is decided here, on the count after a release of the same cycle.
  // Only releases change the count between resolve and commit, so the count
  // read in resolve, less the releases of both cycles, is the count now. The
  // page limit is taken from resolve, because a release only lowers the pages.
  logic commit_released;
  logic commit_at_cap;

  assign commit_released = release_valid && (release_index == commit_index);
  assign commit_at_cap = commit_full && !commit_released;
  assign commit_join = commit_hit && !commit_at_cap && !commit_over;
  assign commit_drop = commit_hit && (commit_at_cap || commit_over) && !decide_control;
  assign commit_bounce = commit_hit && commit_at_cap && decide_control;
  assign commit_reread = commit_join && commit_reread_due;

  assign pinned = (stage_resolve ? match : '0) | ((stage_commit && commit_hit) ? commit_cell : '0);

  // Each cell decodes the release itself rather than through commit_index, so
  // the broadcast of the commit to the cells starts at registers.
  logic [ENTRY_COUNT-1:0] commit_cells;

  for (genvar entry = 0; entry < ENTRY_COUNT; entry++) begin : g_commit_cell
    logic released_here;

    assign released_here = release_valid && (release_index == INDEX_W'(entry));
    assign commit_cells[entry] = stage_commit && commit_cell[entry]
        && (commit_alloc || (commit_hit && !commit_over && (!commit_full || released_here)));
  end

  hd_cmgr_dir #(
      .ENGINE_COUNT(ENGINE_COUNT),
      .CELL_COUNT  (CELL_COUNT)
  ) u_dir (
      .clk              (clk),
      .rst_n            (rst_n),
      .commit_valid     (stage_commit && (commit_join || commit_alloc)),
      .commit_alloc     (commit_alloc),
      .commit_cells     (commit_cells),
      .commit_engine    (commit_index[INDEX_W-1:CELL_BITS]),
      .commit_mark      (commit_mark),
      .commit_reread_due(commit_reread_due),
      .release_valid    (release_valid),
      .release_index    (release_index),
      .done_valid       (done_valid),
      .done_index       (done_index),
      .writeback_taken  (writeback_taken),
      .loaded_valid     (loaded_valid),
      .loaded_index     (loaded_index),
      .pinned           (pinned),
      .occupied         (occupied),
      .count            (count),
      .gen              (gen),
      .reread_mark      (reread_mark),
      .writeback_request(writeback_request),
      .load             (load),
      .free_cells       (free_cells)
  );

  hd_cmgr_pages #(
      .ENTRY_COUNT(ENTRY_COUNT)
  ) u_pages (
      .clk           (clk),
      .rst_n         (rst_n),
      .desc_valid    (desc_wr.valid),
      .desc_handle   (desc_wr.handle),
      .desc_frame_len(desc_wr.desc.frame_len),
      .lookup_read   (take_packet),
      .lookup_handle (lookup.req.handle),
      .frame_pages   (frame_pages),
      .commit_valid  (stage_commit && (commit_join || commit_alloc)),
      .commit_cell   (commit_cell),
      .commit_cells  (commit_cells),
      .commit_index  (commit_index),
      .commit_pages  (decide_pages),
      .release_valid (release_valid),
      .release_index (release_index),
      .queued        (queued)
  );

  // Dispatch in commit order, which is lookup order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      task_out.valid <= 1'b0;
    end else begin
      task_out.valid <= stage_commit && (commit_join || commit_alloc);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_commit) begin
      task_out.task_entry.engine     <= commit_index[INDEX_W-1:CELL_BITS];
      task_out.task_entry.cell_index <= commit_index[CELL_BITS-1:0];
      task_out.task_entry.kind       <= decide_req.kind;
      task_out.task_entry.handle     <= decide_req.handle;
      task_out.task_entry.reread     <= commit_reread;
      task_out.task_entry.alloc      <= commit_alloc;
    end
  end

  // Context request for an allocation or an R6 reread
  assign ctx_push = stage_commit && (commit_alloc || commit_reread);

  always_comb begin
    ctx_entry.engine     = commit_index[INDEX_W-1:CELL_BITS];
    ctx_entry.cell_index = commit_index[CELL_BITS-1:0];
    ctx_entry.reread     = commit_reread;
    ctx_entry.key        = decide_req.key;
    ctx_entry.flow_id    = decide_req.flow_id;
    ctx_entry.bucket1    = decide_req.bucket1;
    ctx_entry.bucket2    = decide_req.bucket2;
    ctx_entry.fp         = decide_req.fp;
    ctx_entry.is_tcp     = decide_req.is_tcp;
    ctx_entry.dir        = decide_req.dir;
    ctx_entry.tcp_flags  = decide_req.tcp_flags;
    ctx_entry.seq        = decide_req.seq;
    ctx_entry.ack        = decide_req.ack;
    ctx_entry.timestamp  = decide_req.timestamp;
    ctx_entry.slot_valid = decide_req.slot_valid;
    ctx_entry.slot       = decide_req.slot;
  end

  hd_fifo #(
      .WIDTH($bits(hd_ctx_req_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_ctx_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ctx_push),
      .in_ready (ctx_queue_ready),
      .in_data  (ctx_entry),
      .out_valid(ctx_req.valid),
      .out_ready(ctx_req.ready),
      .out_data (ctx_req.req),
      .count    (ctx_queue_count)
  );

  // Reference cap and page limit drops
  assign drop_push = stage_commit && commit_drop;
  assign drop_entry.handle = decide_req.handle;
  assign drop_entry.verdict = VERDICT_DROP;
  assign drop_entry.strip = 1'b0;

  hd_fifo #(
      .WIDTH($bits(hd_release_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_drop_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (drop_push),
      .in_ready (drop_queue_ready),
      .in_data  (drop_entry),
      .out_valid(drop_out.valid),
      .out_ready(drop_out.ready),
      .out_data (drop_out.rel),
      .count    (drop_queue_count)
  );

  // -----------------------------------------------------------------------------
  // Control task held at the reference cap
  // -----------------------------------------------------------------------------
  // A control task has no frame to drop, so at the cap it waits here and is
  // admitted again once its cell has room.
  logic [REF_W-1:0] hold_count;

  always_comb begin
    hold_count = '0;
    for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
      hold_count |= (hold_index == INDEX_W'(entry)) ? count[entry] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      hold_armed <= 1'b0;
    end else begin
      if (stage_commit && commit_bounce) begin
        hold_valid <= 1'b1;
      end else if (take_hold) begin
        hold_valid <= 1'b0;
      end
      hold_armed <= hold_valid && !take_hold && !(stage_commit && commit_bounce)
          && (hold_count < REF_W'(REF_CAP));
    end
  end

  always_ff @(posedge clk) begin
    if (stage_commit && commit_bounce) begin
      hold_req   <= decide_req;
      hold_index <= commit_index;
    end
  end

  // -----------------------------------------------------------------------------
  // Write-back commands
  // -----------------------------------------------------------------------------
  hd_cmgr_wbq #(
      .ENGINE_COUNT(ENGINE_COUNT),
      .CELL_COUNT  (CELL_COUNT)
  ) u_wbq (
      .clk      (clk),
      .rst_n    (rst_n),
      .request  (writeback_request),
      .gen      (gen),
      .pending  (writeback_pending),
      .taken    (writeback_taken),
      .cmd_valid(wb_cmd.valid),
      .cmd_ready(wb_cmd.ready),
      .cmd      (wb_cmd.cmd)
  );

  // -----------------------------------------------------------------------------
  // Idle and statistics
  // -----------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle                 <= 1'b0;
      stat_lookup          <= 1'b0;
      stat_cell_hit        <= 1'b0;
      stat_cell_miss       <= 1'b0;
      stat_ref_cap_drop    <= 1'b0;
      stat_page_limit_drop <= 1'b0;
    end else begin
      idle <= (free_cells == (INDEX_W + 1)'(ENTRY_COUNT)) && !stage_compare && !stage_combine
          && !stage_resolve && !stage_commit && !hold_valid && !ctx_req.valid
          && !drop_out.valid && !task_out.valid;
      stat_lookup <= stage_commit && !commit_bounce;
      stat_cell_hit <= stage_commit && commit_join;
      stat_cell_miss <= stage_commit && commit_alloc;
      stat_ref_cap_drop <= stage_commit && commit_drop && commit_at_cap;
      stat_page_limit_drop <= stage_commit && commit_drop && !commit_at_cap;
    end
  end

endmodule
