// =============================================================================
// hd_cmgr_scoreboard.svh: context manager testbench checks and monitors
// =============================================================================

// Included into hd_cmgr_env, whose scoreboard state these read and update.

// -----------------------------------------------------------------------------
// Scoreboard helpers
// -----------------------------------------------------------------------------
function automatic int entry_of(logic [ENGINE_W-1:0] engine, logic [CELL_W-1:0] cell_index);
  return int'(engine) * CELL_COUNT + int'(cell_index);
endfunction

function automatic int releases_before(int entry, longint edge_limit);
  int total = 0;
  foreach (cell_releases[entry][position]) begin
    if (cell_releases[entry][position] <= edge_limit) begin
      total++;
    end
  end
  return total;
endfunction

function automatic int recent_releases(longint since);
  int total = 0;
  foreach (release_edges[position]) begin
    if (release_edges[position] >= since) begin
      total++;
    end
  end
  return total;
endfunction

// Cells that the unit may have seen at the cap a few cycles ago: the count
// here plus the releases that it may not yet have applied
function automatic logic [ENTRY_COUNT-1:0] cells_near_cap();
  logic [ENTRY_COUNT-1:0] near = '0;
  for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
    if (cell_owner[entry] != NONE) begin
      int recent = 0;
      foreach (cell_releases[entry][position]) begin
        if (cell_releases[entry][position] >= edge_count - CAP_WINDOW) begin
          recent++;
        end
      end
      near[entry] = cell_count[entry] + recent >= REF_CAP;
    end
  end
  return near;
endfunction

// Pages of a cell that the unit may still count: the model's pages plus those
// of the releases it may not yet have applied
function automatic logic [ENTRY_COUNT-1:0][11:0] pages_seen();
  logic [ENTRY_COUNT-1:0][11:0] seen = '0;
  for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
    int pages = cell_pages[entry];
    foreach (cell_releases[entry][position]) begin
      if (cell_releases[entry][position] >= edge_count - CAP_WINDOW) begin
        pages += cell_release_pages[entry][position];
      end
    end
    seen[entry] = 12'(pages);
  end
  return seen;
endfunction

function automatic int limit_of(int free);
  return free >> SHARE_SHIFT;
endfunction

function automatic int limit_low();
  int low = PAGES;
  foreach (free_history[position]) begin
    low = (free_history[position] < low) ? free_history[position] : low;
  end
  return limit_of(low);
endfunction

function automatic int limit_high();
  int high = 0;
  foreach (free_history[position]) begin
    high = (free_history[position] > high) ? free_history[position] : high;
  end
  return limit_of(high);
endfunction

// A cell leaves: only at count zero with its latest generation written
function automatic void retire(int entry);
  int owner = cell_owner[entry];
  if (!cell_removable[entry]) begin
    fail($sformatf(
         "cell %0d of key %0d reused before its latest write-back (count %0d)",
         entry,
         owner,
         cell_count[entry]
         ));
  end
  if (cell_tasks[entry].size() != 0) begin
    fail($sformatf("cell %0d left with %0d tasks queued", entry, cell_tasks[entry].size()));
  end
  if (owner != NONE && key_cell[owner] == entry) begin
    key_cell[owner] = NONE;
  end
  cell_owner[entry] = NONE;
  cell_removable[entry] = 1'b0;
  engine_free_since[entry] = edge_count;
  removals++;
endfunction

// Packets of one key leave in lookup order; skipped ones must be cap drops
function automatic void order_check(int handle);
  int key = handle_key[handle];
  int position = NONE;
  foreach (key_pending[key][index]) begin
    if (position == NONE && key_pending[key][index] == handle) begin
      position = index;
    end
  end
  if (position == NONE) begin
    fail($sformatf("handle %0d of key %0d dispatched but never accepted or twice", handle, key));
    return;
  end
  for (int index = 0; index < position; index++) begin
    must_drop[key_pending[key][0]] = 1'b1;
    void'(key_pending[key].pop_front());
  end
  void'(key_pending[key].pop_front());
endfunction

function automatic void check_placement(int entry);
  int     engine = entry / CELL_COUNT;
  longint settled = edge_count - 12;
  int     slack = recent_releases(edge_count - 12) + 1;
  for (int other = 0; other < ENGINE_COUNT; other++) begin
    bit long_free = 1'b0;
    for (int index = 0; index < CELL_COUNT; index++) begin
      if (cell_owner[other*CELL_COUNT+index] == NONE
          && engine_free_since[other*CELL_COUNT+index] < settled) begin
        long_free = 1'b1;
      end
    end
    if (long_free && other != engine && engine_load[engine] > engine_load[other] + slack) begin
      fail($sformatf(
           "placement in engine %0d (load %0d) beside engine %0d (load %0d)",
           engine,
           engine_load[engine],
           other,
           engine_load[other]
           ));
    end
  end
endfunction

// -----------------------------------------------------------------------------
// Dispatch monitor
// -----------------------------------------------------------------------------
function automatic void observe_commit();
  int       handle;
  int       key;
  int       entry;
  hd_task_t entry_task;

  if (stat_lookup) begin
    stat_lookups++;
    last_progress = edge_count;
  end
  if (stat_ref_cap_drop || stat_page_limit_drop) begin
    if (!stat_lookup || task_bus.valid || stat_cell_hit || stat_cell_miss
        || (stat_ref_cap_drop && stat_page_limit_drop)) begin
      fail("drop pulse beside another outcome");
    end
    drop_views.push_back('{
        page_limit: stat_page_limit_drop,
        near_cap: cells_near_cap(),
        pages_seen: pages_seen(),
        limit_low: 32'(limit_low())
    });
  end
  if (!task_bus.valid) begin
    if (stat_cell_hit || stat_cell_miss) begin
      fail("hit or miss pulse without a task");
    end
    if (stat_lookup && !stat_ref_cap_drop && !stat_page_limit_drop) begin
      fail("lookup pulse without a task or a drop");
    end
    return;
  end

  entry_task = task_bus.task_entry;
  handle = int'(entry_task.handle);
  key = handle_key[handle];
  entry = entry_of(entry_task.engine, entry_task.cell_index);
  if (!stat_lookup || (stat_cell_hit == stat_cell_miss)) begin
    fail("task without exactly one of the hit and miss pulses");
  end
  if (entry_task.engine >= ENGINE_W'(ENGINE_COUNT)) begin
    fail($sformatf("task for engine %0d", entry_task.engine));
    return;
  end
  if (!handle_busy[handle]) begin
    fail($sformatf("task for idle handle %0d", handle));
    return;
  end
  if (entry_task.kind != (handle_control[handle] ? TASK_EXPIRY : TASK_PACKET)) begin
    fail($sformatf("task kind %0d for handle %0d", entry_task.kind, handle));
  end

  if (handle_control[handle]) begin
    dispatched_controls++;
  end else begin
    dispatched_packets++;
    order_check(handle);
  end

  if (stat_cell_miss) begin
    // Allocation: the key has no live cell, the cell is free
    int old_cell = key_cell[key];
    allocations++;
    if (old_cell != NONE) begin
      if (old_cell == entry || cell_removable[old_cell]) begin
        retire(old_cell);
      end else begin
        fail($sformatf("key %0d allocated cell %0d while cell %0d holds it", key, entry, old_cell));
      end
    end
    if (cell_owner[entry] != NONE) begin
      retire(entry);
    end
    check_placement(entry);
    cell_owner[entry] = key;
    cell_count[entry] = 1;
    cell_removable[entry] = 1'b0;
    cell_mark[entry] = !handle_control[handle] && handle_syn[handle];
    cell_releases[entry].delete();
    cell_release_pages[entry].delete();
    if (cell_pages[entry] != 0) begin
      fail($sformatf("cell %0d allocated with %0d pages queued", entry, cell_pages[entry]));
    end
    cell_loaded[entry] = 1'b0;
    cell_reread_dlv[entry] = 0;
    key_cell[key] = entry;
    if (entry_task.reread) begin
      fail("allocation with the reread flag");
    end
    ctx_expected.push_back('{entry: INDEX_W'(entry), reread: 1'b0, key: 10'(key)});
  end else begin
    bit reread_due;
    joins++;
    if (cell_owner[entry] != key || key_cell[key] != entry) begin
      fail($sformatf("key %0d joined cell %0d owned by key %0d", key, entry, cell_owner[entry]));
      return;
    end
    cell_removable[entry] = 1'b0;
    cell_count[entry]++;
    // The unit counts at least the model's pages, so a join above the share
    // of the highest recent free count is wrong
    if (!handle_control[handle] && cell_pages[entry] != 0
        && cell_pages[entry] + handle_pages[handle] > limit_high()) begin
      fail($sformatf(
           "handle %0d of %0d pages joined cell %0d holding %0d pages, limit %0d",
           handle,
           handle_pages[handle],
           entry,
           cell_pages[entry],
           limit_high()
           ));
    end
    reread_due = cell_mark[entry] && !handle_control[handle] && !handle_syn[handle];
    if (entry_task.reread != reread_due) begin
      fail($sformatf(
           "reread %0d for handle %0d in cell %0d, expected %0d",
           entry_task.reread,
           handle,
           entry,
           reread_due
           ));
    end
    if (reread_due) begin
      rereads++;
      cell_mark[entry] = 1'b0;
      ctx_expected.push_back('{entry: INDEX_W'(entry), reread: 1'b1, key: 10'(key)});
    end
  end

  if (cell_count[entry] > REF_CAP) begin
    fail($sformatf("cell %0d holds %0d references", entry, cell_count[entry]));
  end
  engine_load[entry/CELL_COUNT]++;
  cell_pages[entry] += handle_pages[handle];
  handle_reread[handle] = entry_task.reread;
  handle_dispatched[handle] = 1'b1;
  handle_dispatch_edge[handle] = edge_count;
  handle_cell[handle] = entry;
  cell_tasks[entry].push_back(handle);
endfunction

// -----------------------------------------------------------------------------
// Drop, context request and write-back monitors
// -----------------------------------------------------------------------------
function automatic void observe_drop();
  int         handle = int'(drop_bus.rel.handle);
  int         key = handle_key[handle];
  drop_view_t view;
  int         entry;
  if (drop_bus.rel.verdict != VERDICT_DROP) begin
    fail("cap drop without the drop verdict");
  end
  if (!handle_busy[handle] || handle_control[handle]) begin
    fail($sformatf("drop of handle %0d, which is not a packet in flight", handle));
    return;
  end
  if (drop_views.size() == 0) begin
    fail("drop without a drop pulse");
    return;
  end
  view  = drop_views.pop_front();
  entry = key_cell[key];
  if (entry == NONE) begin
    fail($sformatf("handle %0d of key %0d dropped without a cell", handle, key));
  end else if (!view.page_limit && !view.near_cap[entry]) begin
    fail($sformatf("handle %0d of key %0d dropped below the cap", handle, key));
  end else if (view.page_limit && (view.pages_seen[entry] == '0
      || int'(view.pages_seen[entry]) + handle_pages[handle] <= int'(view.limit_low))) begin
    fail($sformatf(
         "handle %0d of %0d pages dropped with at most %0d pages in cell %0d, limit %0d",
         handle,
         handle_pages[handle],
         view.pages_seen[entry],
         entry,
         view.limit_low
         ));
  end
  if (must_drop[handle]) begin
    must_drop[handle] = 1'b0;
  end else if (key_pending[key].size() > 0 && key_pending[key][0] == handle) begin
    void'(key_pending[key].pop_front());
  end else begin
    fail($sformatf("drop of handle %0d out of lookup order", handle));
  end
  dropped++;
  if (view.page_limit) begin
    page_drops++;
  end else begin
    cap_drops++;
  end
  key_drops[key]++;
  free_handle(handle);
  last_progress = edge_count;
endfunction

function automatic void observe_ctx_req();
  hd_ctx_req_t request = ctx_req_bus.req;
  ctx_expect_t expected;
  int          entry = entry_of(request.engine, request.cell_index);
  if (ctx_expected.size() == 0) begin
    fail($sformatf("unexpected context request for cell %0d", entry));
    return;
  end
  expected = ctx_expected.pop_front();
  if (entry != int'(expected.entry) || request.reread != expected.reread
      || request.key != key_table[expected.key]
      || request.flow_id != (32'hF000_0000 | 32'(expected.key))) begin
    fail($sformatf(
         "context request cell %0d reread %0d, expected cell %0d reread %0d key %0d",
         entry,
         request.reread,
         expected.entry,
         expected.reread,
         expected.key
         ));
  end
  // Fields that the lookups of a key all carry alike
  if (request.is_tcp != !key_udp[expected.key] || request.dir != expected.key[0]
      || request.bucket1 != BUCKET_BITS'(expected.key * 7)
      || request.bucket2 != BUCKET_BITS'(expected.key * 13)
      || request.fp != FP_W'(expected.key % 15 + 1)) begin
    fail($sformatf(
         "context request for key %0d: is_tcp %0d dir %0d buckets %0h %0h fp %0h",
         expected.key,
         request.is_tcp,
         request.dir,
         request.bucket1,
         request.bucket2,
         request.fp
         ));
  end
  deliveries.push_back('{due: edge_count + 64'(pick(world_random, dlv_delay_min, dlv_delay_max)),
                       entry: INDEX_W'(entry), reread: request.reread});
endfunction

logic wb_cmd_seen;
hd_wb_cmd_t wb_cmd_last;

function automatic void observe_wb_cmd();
  hd_wb_cmd_t command = wb_cmd_bus.cmd;
  int         entry = entry_of(command.engine, command.cell_index);
  bit         fresh = !wb_cmd_seen || (wb_cmd_last != command);
  if (fresh) begin
    int expected_gen = releases_before(entry, edge_count - GEN_LAG);
    if (cell_owner[entry] == NONE) begin
      fail($sformatf("write-back command for free cell %0d", entry));
    end
    if (cell_wb_out[entry]) begin
      fail($sformatf("second write-back in progress for cell %0d", entry));
    end
    if (int'(command.gen) != expected_gen) begin
      fail($sformatf(
           "write-back of cell %0d names generation %0d, current %0d",
           entry,
           command.gen,
           expected_gen
           ));
    end
  end
  if (wb_cmd_bus.ready) begin
    writebacks++;
    cell_wb_out[entry] = 1'b1;
    dones.push_back('{due: edge_count + 64'(pick(world_random, done_delay_min, done_delay_max)),
                    entry: INDEX_W'(entry), gen: command.gen});
    wb_cmd_seen = 1'b0;
  end else begin
    wb_cmd_seen = 1'b1;
    wb_cmd_last = command;
  end
endfunction


// -----------------------------------------------------------------------------
// Queued pages
// -----------------------------------------------------------------------------
// The unit adds a frame's pages one edge before the model and subtracts a
// release's pages three edges after it, so it never counts fewer.
`ifndef HD_ROUTED_NETLIST
always @(negedge clk) begin
  if (rst_n) begin
    for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
      if (int'(u_dut.queued[entry]) < cell_pages[entry]) begin
        fail($sformatf(
             "cell %0d counts %0d queued pages, the model %0d",
             entry,
             u_dut.queued[entry],
             cell_pages[entry]
             ));
      end
    end
  end
end
`endif
