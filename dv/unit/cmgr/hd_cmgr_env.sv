// =============================================================================
// hd_cmgr_env.sv: context manager testbench, neighbours and scoreboard
// =============================================================================

// The environment plays the parser, the flow table, the engines, the binder
// and the write-back path around hd_cmgr, and checks every output against its
// own model of the directory. TEST selects the stimulus program.
module hd_cmgr_env #(
    parameter string       TEST = "random",
    parameter int unsigned SEED = 1
);
  import hd_pkg::*;

  localparam int INDEX_W = $clog2(DIR_ENTRIES);
  localparam int HANDLES = 1 << HANDLE_W;
  localparam int MAX_KEYS = 512;
  localparam int BIT_KEYS = 480;
  localparam int NONE = -1;
  localparam longint WATCHDOG_CYCLES = 400000;
  localparam int STALL_CYCLES = 20000;
  // Edges from a release on the port to a write-back command that includes it
  localparam int GEN_LAG = 4;
  // Edges from a cap drop's commit back past the releases it may not have seen
  localparam int CAP_WINDOW = 8;

  // -----------------------------------------------------------------------------
  // Clock, reset and the unit
  // -----------------------------------------------------------------------------
  logic    clk = 1'b0;
  logic    rst_n;
  hd_cfg_t cfg;
  logic    idle;
  logic    stat_lookup;
  logic    stat_cell_hit;
  logic    stat_cell_miss;
  logic    stat_ref_cap_drop;

  always #1 clk = ~clk;

  hd_lookup_if lookup_bus ();
  hd_lookup_if control_bus ();
  hd_task_if task_bus ();
  hd_ctx_req_if ctx_req_bus ();
  hd_ctx_dlv_if ctx_dlv_bus ();
  hd_release_if drop_bus ();
  hd_ref_if ref_bus ();
  hd_wb_cmd_if wb_cmd_bus ();
  hd_wb_done_if wb_done_bus ();

  hd_cmgr u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .lookup           (lookup_bus),
      .control          (control_bus),
      .task_out         (task_bus),
      .ctx_req          (ctx_req_bus),
      .ctx_dlv          (ctx_dlv_bus),
      .drop_out         (drop_bus),
      .ref_in           (ref_bus),
      .wb_cmd           (wb_cmd_bus),
      .wb_done          (wb_done_bus),
      .idle             (idle),
      .stat_lookup      (stat_lookup),
      .stat_cell_hit    (stat_cell_hit),
      .stat_cell_miss   (stat_cell_miss),
      .stat_ref_cap_drop(stat_ref_cap_drop)
  );

  // -----------------------------------------------------------------------------
  // Knobs of the neighbours
  // -----------------------------------------------------------------------------
  int lookup_pct = 100;  // chance that a queued lookup is presented
  int ctx_ready_pct = 100;
  int dlv_delay_min = 2;
  int dlv_delay_max = 2;
  int run_min = 1;
  int run_max = 1;
  int release_pct = 100;
  int wb_ready_pct = 100;
  int done_delay_min = 1;
  int done_delay_max = 1;
  int drop_ready_pct = 100;
  bit ftab_hold = 1'b0;  // ctx_req.ready held low
  bit dlv_hold = 1'b0;  // deliveries wait
  bit engine_hold = 1'b0;  // no task starts
  bit bind_hold = 1'b0;  // completions wait for release_one
  bit wb_hold = 1'b0;  // wb_cmd.ready held low
  bit done_hold = 1'b0;  // write-back dones wait
  int release_requests = 0;

  // -----------------------------------------------------------------------------
  // Random numbers, one generator per process
  // -----------------------------------------------------------------------------
  function automatic int unsigned next_random(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int pick(ref int unsigned state, input int low, input int high);
    if (high <= low) begin
      return low;
    end
    return low + int'(next_random(state) % unsigned'(high - low + 1));
  endfunction

  function automatic bit chance(ref int unsigned state, input int percent);
    return int'(next_random(state) % 100) < percent;
  endfunction

  int unsigned world_random;
  int unsigned lookup_random;
  int unsigned test_random;

  // -----------------------------------------------------------------------------
  // Errors and the end of a run
  // -----------------------------------------------------------------------------
  int          errors = 0;
  longint      edge_count = 0;

  task automatic finish_run();
    $display(
        "%0d edges: %0d packets, %0d dropped, %0d control, %0d allocations, %0d joins, %0d rereads, %0d write-backs, %0d removals",
        edge_count, sent_packets, dropped, sent_controls, allocations, joins, rereads, writebacks,
        removals);
    if (errors == 0) begin
      $display("RESULT: PASS %s", TEST);
    end else begin
      $display("RESULT: FAIL %s %0d errors", TEST, errors);
    end
    $finish;
  endtask

  function automatic void fail(string message);
    errors++;
    $display("ERROR at edge %0d: %s", edge_count, message);
    if (errors >= 5) begin
      $display("RESULT: FAIL %s %0d errors", TEST, errors);
      $finish;
    end
  endfunction

  // -----------------------------------------------------------------------------
  // Keys: key k and k ^ 1 differ in one bit, so matches must be exact
  // -----------------------------------------------------------------------------
  hd_key_t key_table[MAX_KEYS];

  function automatic void build_keys(int unsigned seed);
    int unsigned state = seed * 32'h9E37_79B9 + 32'h1234_5677;
    for (int pair = 0; pair < MAX_KEYS / 2; pair++) begin
      logic [KEY_W-1:0] bits;
      int               flip;
      for (int word = 0; word < (KEY_W + 31) / 32; word++) begin
        bits = (bits << 32) | KEY_W'(next_random(state));
      end
      flip = pick(state, 0, KEY_W - 1);
      key_table[2*pair] = bits;
      bits[flip] = !bits[flip];
      key_table[2*pair+1] = bits;
    end
    // Keys from BIT_KEYS on differ from the first of them in one bit each,
    // spread over every compare slice
    for (int index = 1; BIT_KEYS + index < MAX_KEYS; index++) begin
      key_table[BIT_KEYS+index] = key_table[BIT_KEYS] ^ (KEY_W'(1) << ((index * 11) % KEY_W));
    end
  endfunction

  // -----------------------------------------------------------------------------
  // Scoreboard state
  // -----------------------------------------------------------------------------
  // Lookups by handle
  int     handle_key          [    HANDLES];
  bit     handle_control      [    HANDLES];
  bit     handle_syn          [    HANDLES];
  bit     handle_busy         [    HANDLES];
  bit     handle_reread       [    HANDLES];
  bit     must_drop           [    HANDLES];
  bit     handle_dispatched   [    HANDLES];
  longint handle_dispatch_edge[    HANDLES];
  int     handle_cell         [    HANDLES];
  int     free_handles        [          $];

  // Packets accepted and not yet dispatched or dropped, by key
  int     key_pending         [   MAX_KEYS] [$];
  int     key_cell            [   MAX_KEYS];

  // Directory as the neighbours see it
  int     cell_owner          [DIR_ENTRIES];
  int     cell_count          [DIR_ENTRIES];
  bit     cell_removable      [DIR_ENTRIES];
  bit     cell_mark           [DIR_ENTRIES];
  bit     cell_wb_out         [DIR_ENTRIES];
  longint cell_releases       [DIR_ENTRIES] [$];
  int     engine_load         [    ENGINES];
  longint engine_free_since   [DIR_ENTRIES];
  longint release_edges       [          $];

  // Engines
  int     cell_tasks          [DIR_ENTRIES] [$];
  bit     cell_loaded         [DIR_ENTRIES];
  int     cell_reread_dlv     [DIR_ENTRIES];
  longint cell_finish         [DIR_ENTRIES];

  // Neighbour queues
  typedef struct packed {
    logic [INDEX_W-1:0] entry;
    logic               reread;
    logic [9:0]         key;
  } ctx_expect_t;

  typedef struct packed {
    longint             due;
    logic [INDEX_W-1:0] entry;
    logic               reread;
  } delivery_t;

  typedef struct packed {
    longint             due;
    logic [INDEX_W-1:0] entry;
    logic [GEN_W-1:0]   gen;
  } done_t;

  ctx_expect_t                   ctx_expected            [$];
  delivery_t                     deliveries              [$];
  int                            completions             [$];
  done_t                         dones                   [$];
  logic        [DIR_ENTRIES-1:0] drop_pulses             [$];
  hd_lookup_t                    packet_queue            [$];
  hd_lookup_t                    control_queue           [$];

  // Counts for the end checks
  int                            sent_packets = 0;
  int                            sent_controls = 0;
  int                            dispatched_packets = 0;
  int                            dispatched_controls = 0;
  int                            dropped = 0;
  int                            allocations = 0;
  int                            joins = 0;
  int                            rereads = 0;
  int                            writebacks = 0;
  int                            removals = 0;
  int                            stat_lookups = 0;
  longint                        last_progress = 0;
  longint                        last_accept_edge = 0;
  longint                        last_release_edge = 0;

  // -----------------------------------------------------------------------------
  // Lookup construction
  // -----------------------------------------------------------------------------
  function automatic int take_handle();
    int handle;
    if (free_handles.size() == 0) begin
      return NONE;
    end
    handle = free_handles.pop_front();
    handle_busy[handle] = 1'b1;
    return handle;
  endfunction

  function automatic hd_lookup_t make_lookup(int key, int handle, bit control, bit syn,
                                             hd_task_kind_e kind);
    hd_lookup_t request;
    request                   = '0;
    request.kind              = kind;
    request.handle            = HANDLE_W'(handle);
    request.key               = key_table[key];
    request.flow_id           = 32'hF000_0000 | 32'(key);
    request.bucket1           = BUCKET_BITS'(key * 7);
    request.bucket2           = BUCKET_BITS'(key * 13);
    request.fp                = FP_W'(key % 15 + 1);
    request.is_tcp            = 1'b1;
    request.dir               = key[0];
    request.tcp_flags         = syn ? 8'h02 : 8'h10;
    request.seq               = 32'(handle);
    request.timestamp         = 64'(edge_count);
    request.slot_valid        = control;
    request.slot              = SLOT_W'(key * 3);
    handle_key[handle]        = key;
    handle_control[handle]    = control;
    handle_syn[handle]        = syn;
    handle_reread[handle]     = 1'b0;
    must_drop[handle]         = 1'b0;
    handle_dispatched[handle] = 1'b0;
    return request;
  endfunction

  // Queue a packet; returns its handle
  function automatic int queue_packet(int key, bit syn);
    int handle = take_handle();
    if (handle == NONE) begin
      return NONE;
    end
    packet_queue.push_back(make_lookup(key, handle, 1'b0, syn, TASK_PACKET));
    sent_packets++;
    return handle;
  endfunction

  function automatic int queue_control(int key);
    int handle = take_handle();
    if (handle == NONE) begin
      return NONE;
    end
    control_queue.push_back(make_lookup(key, handle, 1'b1, 1'b0, TASK_EXPIRY));
    sent_controls++;
    return handle;
  endfunction

  // -----------------------------------------------------------------------------
  // Lookup and control drivers
  // -----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_bus.valid  <= 1'b0;
      control_bus.valid <= 1'b0;
    end else begin
      if (lookup_bus.valid && lookup_bus.ready) begin
        key_pending[handle_key[lookup_bus.req.handle]].push_back(int'(lookup_bus.req.handle));
        last_accept_edge = edge_count;
      end
      if (!lookup_bus.valid || lookup_bus.ready) begin
        if (packet_queue.size() > 0 && chance(lookup_random, lookup_pct)) begin
          lookup_bus.valid <= 1'b1;
          lookup_bus.req   <= packet_queue.pop_front();
        end else begin
          lookup_bus.valid <= 1'b0;
        end
      end

      if (control_bus.valid && control_bus.ready) begin
        last_accept_edge = edge_count;
      end
      if (!control_bus.valid || control_bus.ready) begin
        if (control_queue.size() > 0) begin
          control_bus.valid <= 1'b1;
          control_bus.req   <= control_queue.pop_front();
        end else begin
          control_bus.valid <= 1'b0;
        end
      end
    end
  end

  `include "dv/unit/cmgr/hd_cmgr_scoreboard.svh"

  // -----------------------------------------------------------------------------
  // Neighbour drivers
  // -----------------------------------------------------------------------------
  // A done decides before a release of the same edge, as in the directory.
  function automatic void drive_done();
    done_t done;
    int    entry;
    wb_done_bus.valid <= 1'b0;
    if (done_hold || dones.size() == 0 || dones[0].due > edge_count) begin
      return;
    end
    done  = dones.pop_front();
    entry = int'(done.entry);
    wb_done_bus.valid <= 1'b1;
    wb_done_bus.done <= '{
        engine: done.entry[INDEX_W-1:CELL_W],
        cell_index: done.entry[CELL_W-1:0],
        gen: done.gen,
        slot_valid: 1'b0,
        slot: '0
    };
    cell_wb_out[entry] = 1'b0;
    if (cell_count[entry] == 0 && int'(done.gen) == cell_releases[entry].size()) begin
      cell_removable[entry] = 1'b1;
    end
  endfunction

  function automatic void drive_release();
    int entry;
    ref_bus.valid <= 1'b0;
    if (completions.size() == 0) begin
      return;
    end
    if (bind_hold ? release_requests == 0 : !chance(world_random, release_pct)) begin
      return;
    end
    if (bind_hold) begin
      release_requests--;
    end
    entry = completions.pop_front();
    ref_bus.valid <= 1'b1;
    ref_bus.ref_cell <= '{engine: ENGINE_W'(entry / CELLS), cell_index: CELL_W'(entry % CELLS)};
    if (cell_count[entry] <= 0) begin
      fail($sformatf("release of cell %0d at count %0d", entry, cell_count[entry]));
    end
    cell_count[entry]--;
    cell_releases[entry].push_back(edge_count);
    release_edges.push_back(edge_count);
    last_release_edge = edge_count;
    engine_load[entry/CELLS]--;
    last_progress = edge_count;
  endfunction

  function automatic void drive_delivery();
    ctx_dlv_bus.valid <= 1'b0;
    if (dlv_hold) begin
      return;
    end
    foreach (deliveries[index]) begin
      if (deliveries[index].due <= edge_count) begin
        delivery_t delivery = deliveries[index];
        int entry = int'(delivery.entry);
        deliveries.delete(index);
        ctx_dlv_bus.valid <= 1'b1;
        ctx_dlv_bus.dlv.engine <= delivery.entry[INDEX_W-1:CELL_W];
        ctx_dlv_bus.dlv.cell_index <= delivery.entry[CELL_W-1:0];
        ctx_dlv_bus.dlv.source <= delivery.reread ? CTX_REREAD_NONE : CTX_FRESH;
        if (delivery.reread) begin
          cell_reread_dlv[entry]++;
        end else begin
          cell_loaded[entry] = 1'b1;
        end
        return;
      end
    end
  endfunction

  // Each cell runs its tasks in order once loaded, a reread task once its
  // reread delivery is in
  function automatic void step_engines();
    for (int entry = 0; entry < DIR_ENTRIES; entry++) begin
      if (cell_tasks[entry].size() == 0) begin
        continue;
      end
      if (cell_finish[entry] == 0) begin
        int handle = cell_tasks[entry][0];
        if (!engine_hold && cell_loaded[entry]
            && (!handle_reread[handle] || cell_reread_dlv[entry] > 0)) begin
          cell_finish[entry] = edge_count + 64'(pick(world_random, run_min, run_max));
        end
      end else if (cell_finish[entry] <= edge_count) begin
        int handle = cell_tasks[entry].pop_front();
        if (handle_reread[handle]) begin
          cell_reread_dlv[entry]--;
        end
        cell_finish[entry] = 0;
        completions.push_back(entry);
        handle_busy[handle] = 1'b0;
        free_handles.push_back(handle);
      end
    end
  endfunction

  // -----------------------------------------------------------------------------
  // World step, once per edge in a fixed order
  // -----------------------------------------------------------------------------
  always @(posedge clk) begin
    edge_count++;
    if (!rst_n) begin
      ctx_req_bus.ready <= 1'b0;
      ctx_dlv_bus.valid <= 1'b0;
      drop_bus.ready    <= 1'b0;
      ref_bus.valid     <= 1'b0;
      wb_cmd_bus.ready  <= 1'b0;
      wb_done_bus.valid <= 1'b0;
      wb_cmd_seen = 1'b0;
    end else begin
      observe_commit();
      if (drop_bus.valid && drop_bus.ready) begin
        observe_drop();
      end
      if (ctx_req_bus.valid && ctx_req_bus.ready) begin
        observe_ctx_req();
      end
      if (wb_cmd_bus.valid) begin
        observe_wb_cmd();
      end else begin
        wb_cmd_seen = 1'b0;
      end
      drive_done();
      drive_release();
      drive_delivery();
      step_engines();
      ctx_req_bus.ready <= !ftab_hold && chance(world_random, ctx_ready_pct);
      wb_cmd_bus.ready  <= !wb_hold && chance(world_random, wb_ready_pct);
      drop_bus.ready    <= chance(world_random, drop_ready_pct);
    end
  end

  // -----------------------------------------------------------------------------
  // Watchdogs
  // -----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (edge_count > WATCHDOG_CYCLES) begin
      fail("watchdog: the test ran too long");
      finish_run();
    end
    if (rst_n && edge_count - last_progress > STALL_CYCLES) begin
      fail("watchdog: no progress");
      finish_run();
    end
  end

  // -----------------------------------------------------------------------------
  // Test helpers
  // -----------------------------------------------------------------------------
  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic reset_unit();
    rst_n = 1'b0;
    cfg = '0;
    cfg.enable = 1'b1;
    repeat (6) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Wait until the queues are empty, every task has run and every cell has left
  task automatic drain(int limit = 100000);
    int quiet = 0;
    engine_hold = 1'b0;
    bind_hold = 1'b0;
    dlv_hold = 1'b0;
    ftab_hold = 1'b0;
    wb_hold = 1'b0;
    done_hold = 1'b0;
    for (int step = 0; step < limit && quiet < 40; step++) begin
      @(negedge clk);
      if (idle && packet_queue.size() == 0 && control_queue.size() == 0 && completions.size() == 0
          && dones.size() == 0 && free_handles.size() == HANDLES) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    if (quiet < 40) begin
      fail($sformatf(
           "no drain: idle %0d, %0d handles busy, %0d completions, %0d dones",
           idle,
           HANDLES - free_handles.size(),
           completions.size(),
           dones.size()
           ));
    end
    for (int entry = 0; entry < DIR_ENTRIES; entry++) begin
      if (cell_owner[entry] != NONE) begin
        if (!cell_removable[entry] || cell_count[entry] != 0) begin
          fail($sformatf(
               "idle with cell %0d of key %0d at count %0d",
               entry,
               cell_owner[entry],
               cell_count[entry]
               ));
        end
        retire(entry);
      end
    end
    foreach (must_drop[handle]) begin
      if (must_drop[handle]) begin
        fail($sformatf("handle %0d skipped in lookup order and never dropped", handle));
      end
    end
    if (ctx_expected.size() != 0) begin
      fail($sformatf("%0d context requests never issued", ctx_expected.size()));
    end
    if (dispatched_packets + dropped != sent_packets || dispatched_controls != sent_controls) begin
      fail($sformatf(
           "sent %0d packets and %0d control tasks; %0d dispatched, %0d dropped, %0d control",
           sent_packets,
           sent_controls,
           dispatched_packets,
           dropped,
           dispatched_controls
           ));
    end
    if (stat_lookups != dispatched_packets + dropped + dispatched_controls) begin
      fail($sformatf(
           "%0d lookup pulses for %0d commits",
           stat_lookups,
           dispatched_packets + dropped + dispatched_controls
           ));
    end
  endtask

  // Send one packet and wait until it is accepted; returns the handle
  task automatic send(input int key, input bit syn, output int handle);
    handle = queue_packet(key, syn);
    while (packet_queue.size() != 0 || (lookup_bus.valid && !lookup_bus.ready)) begin
      @(negedge clk);
    end
    @(negedge clk);
  endtask

  // Wait for the task of a handle; returns the cell it went to
  task automatic expect_task(input int handle, output int entry, input int limit = 200);
    entry = NONE;
    for (int step = 0; step < limit; step++) begin
      if (handle_dispatched[handle]) begin
        entry = handle_cell[handle];
        return;
      end
      @(negedge clk);
    end
    fail($sformatf("no task for handle %0d", handle));
  endtask

  task automatic release_one();
    release_requests++;
    while (release_requests != 0) begin
      @(negedge clk);
    end
  endtask

  task automatic check_equal(string what, int actual, int expected);
    if (actual != expected) begin
      fail($sformatf("%s: %0d, expected %0d", what, actual, expected));
    end
  endtask

  `include "dv/unit/cmgr/hd_cmgr_tests.svh"

  // -----------------------------------------------------------------------------
  // Start
  // -----------------------------------------------------------------------------
  initial begin
    world_random  = SEED * 32'h2545_F491 + 1;
    lookup_random = SEED * 32'h9E37_79B9 + 7;
    test_random   = SEED * 32'h8525_3E2B + 3;
    build_keys(SEED);
    for (int handle = 0; handle < HANDLES; handle++) begin
      free_handles.push_back(handle);
      must_drop[handle]   = 1'b0;
      handle_busy[handle] = 1'b0;
    end
    for (int entry = 0; entry < DIR_ENTRIES; entry++) begin
      cell_owner[entry] = NONE;
      cell_count[entry] = 0;
      cell_removable[entry] = 1'b0;
      cell_mark[entry] = 1'b0;
      cell_wb_out[entry] = 1'b0;
      cell_loaded[entry] = 1'b0;
      cell_reread_dlv[entry] = 0;
      cell_finish[entry] = 0;
      engine_free_since[entry] = -1000;
    end
    for (int key = 0; key < MAX_KEYS; key++) begin
      key_cell[key] = NONE;
    end
    for (int engine = 0; engine < ENGINES; engine++) begin
      engine_load[engine] = 0;
    end
    reset_unit();
    run_test();
    finish_run();
  end

endmodule
