// =============================================================================
// hd_cmgr_env.sv: context manager testbench, neighbours and scoreboard
// =============================================================================

// The environment plays the parser, the flow table, the engines, the binder
// and the write-back path around hd_cmgr, and checks every output against its
// own model of the directory. TEST selects the stimulus program, and NAME
// is the test's name in its result line.
module hd_cmgr_env
  import hd_pkg::*;
#(
    parameter string       TEST         = "random",
    parameter string       NAME         = TEST,
    parameter int unsigned SEED         = 1,
    parameter int          ENGINE_COUNT = ENGINES,
    parameter int          CELL_COUNT   = CELLS
);

  localparam int ENTRY_COUNT = ENGINE_COUNT * CELL_COUNT;
  localparam int CELL_BITS = $clog2(CELL_COUNT);
  localparam int INDEX_W = $clog2(ENTRY_COUNT);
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
  // Edges from a free-page count on the port to the commit that used it
  localparam int LIMIT_WINDOW = 12;
  localparam int SHARE_SHIFT = 3;
  localparam int MAX_FRAME_PAGES = (MAX_FRAME_BYTES + PAGE_BYTES - 1) / PAGE_BYTES;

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
  logic    stat_page_limit_drop;
  logic [PAGE_W:0] pages_free;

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
  hd_desc_wr_if desc_bus ();

  hd_cmgr #(
      .ENGINE_COUNT(ENGINE_COUNT),
      .CELL_COUNT  (CELL_COUNT)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg                 (cfg),
      .lookup              (lookup_bus),
      .control             (control_bus),
      .task_out            (task_bus),
      .ctx_req             (ctx_req_bus),
      .ctx_dlv             (ctx_dlv_bus),
      .drop_out            (drop_bus),
      .ref_in              (ref_bus),
      .wb_cmd              (wb_cmd_bus),
      .wb_done             (wb_done_bus),
      .desc_wr             (desc_bus),
      .pages_free          (pages_free),
      .idle                (idle),
      .stat_lookup         (stat_lookup),
      .stat_cell_hit       (stat_cell_hit),
      .stat_cell_miss      (stat_cell_miss),
      .stat_ref_cap_drop   (stat_ref_cap_drop),
      .stat_page_limit_drop(stat_page_limit_drop)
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
  int long_pct = 0;  // chance that a packet is longer than one page
  int frame_pages = 0;  // pages of every packet when set
  int store_pct = 0;  // chance per cycle that other traffic changes its pages
  int store_other = 0;  // pages held by frames outside the model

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
  int unsigned page_random;

  // -----------------------------------------------------------------------------
  // Errors and the end of a run
  // -----------------------------------------------------------------------------
  int          errors = 0;
  longint      edge_count = 0;

  task automatic finish_run();
    $display(
        "%0d edges: %0d packets, %0d dropped (%0d at the cap, %0d at the page limit), %0d control, %0d allocations, %0d joins, %0d rereads, %0d write-backs, %0d removals, %0d pages free at least",
        edge_count, sent_packets, dropped, cap_drops, page_drops, sent_controls, allocations,
        joins, rereads, writebacks, removals, free_low);
    if (errors == 0) begin
      $display("RESULT: PASS %s", NAME);
    end else begin
      $display("RESULT: FAIL %s %0d errors", NAME, errors);
    end
    $finish;
  endtask

  function automatic void fail(string message);
    errors++;
    $display("ERROR at edge %0d: %s", edge_count, message);
    if (errors >= 5) begin
      $display("RESULT: FAIL %s %0d errors", NAME, errors);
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
  int     handle_key          [     HANDLES];
  bit     handle_control      [     HANDLES];
  bit     handle_syn          [     HANDLES];
  bit     handle_busy         [     HANDLES];
  bit     handle_reread       [     HANDLES];
  bit     must_drop           [     HANDLES];
  bit     handle_dispatched   [     HANDLES];
  longint handle_dispatch_edge[     HANDLES];
  int     handle_cell         [     HANDLES];
  int     handle_pages        [     HANDLES];
  bit     handle_desc         [     HANDLES];
  int     free_handles        [           $];

  // Packets accepted and not yet dispatched or dropped, by key
  int     key_pending         [    MAX_KEYS] [$];
  int     key_cell            [    MAX_KEYS];
  int     key_drops           [    MAX_KEYS];
  bit     key_udp             [    MAX_KEYS];

  // Directory as the neighbours see it
  int     cell_owner          [ ENTRY_COUNT];
  int     cell_count          [ ENTRY_COUNT];
  bit     cell_removable      [ ENTRY_COUNT];
  bit     cell_mark           [ ENTRY_COUNT];
  bit     cell_wb_out         [ ENTRY_COUNT];
  longint cell_releases       [ ENTRY_COUNT] [$];
  int     cell_release_pages  [ ENTRY_COUNT] [$];
  int     cell_pages          [ ENTRY_COUNT];
  int     engine_load         [ENGINE_COUNT];
  longint engine_free_since   [ ENTRY_COUNT];
  longint release_edges       [           $];

  // Engines
  int     cell_tasks          [ ENTRY_COUNT] [$];
  bit     cell_loaded         [ ENTRY_COUNT];
  int     cell_reread_dlv     [ ENTRY_COUNT];
  longint cell_finish         [ ENTRY_COUNT];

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

  // What the unit may have seen when it pulsed a drop
  typedef struct packed {
    logic                         page_limit;
    logic [ENTRY_COUNT-1:0]       near_cap;
    logic [ENTRY_COUNT-1:0][11:0] pages_seen;
    logic [31:0]                  limit_low;
  } drop_view_t;

  typedef struct packed {
    logic [31:0] entry;
    logic [31:0] pages;
  } completion_t;

  ctx_expect_t ctx_expected            [$];
  delivery_t   deliveries              [$];
  completion_t completions             [$];
  done_t       dones                   [$];
  drop_view_t  drop_views              [$];
  int          desc_queue              [$];
  hd_lookup_t  packet_queue            [$];
  hd_lookup_t  control_queue           [$];

  // Counts for the end checks
  int          sent_packets = 0;
  int          sent_controls = 0;
  int          dispatched_packets = 0;
  int          dispatched_controls = 0;
  int          dropped = 0;
  int          allocations = 0;
  int          joins = 0;
  int          rereads = 0;
  int          writebacks = 0;
  int          removals = 0;
  int          cap_drops = 0;
  int          page_drops = 0;
  int          stat_lookups = 0;
  longint      last_progress = 0;
  longint      last_accept_edge = 0;
  longint      last_release_edge = 0;

  // Frame store: pages of the packets in flight, and the free count history
  int          pages_held = 0;
  int          free_low = PAGES;
  int          free_history            [$];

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
    request.is_tcp            = !key_udp[key];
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
    handle_pages[handle]      = 0;
    handle_desc[handle]       = control;
    return request;
  endfunction

  function automatic int next_pages();
    if (frame_pages > 0) begin
      return frame_pages;
    end
    return chance(page_random, long_pct) ? pick(page_random, 2, MAX_FRAME_PAGES) : 1;
  endfunction

  // Queue a packet and its descriptor write; returns its handle, or NONE when
  // the handles or the frame store's pages are used up
  function automatic int queue_packet(int key, bit syn);
    int handle;
    int pages = next_pages();
    if (pages_held + store_other + pages > PAGES) begin
      return NONE;
    end
    handle = take_handle();
    if (handle == NONE) begin
      return NONE;
    end
    packet_queue.push_back(make_lookup(key, handle, 1'b0, syn, TASK_PACKET));
    handle_pages[handle] = pages;
    pages_held += pages;
    desc_queue.push_back(handle);
    sent_packets++;
    return handle;
  endfunction

  function automatic void free_handle(int handle);
    handle_busy[handle] = 1'b0;
    pages_held -= handle_pages[handle];
    free_handles.push_back(handle);
  endfunction

  // A length that rounds up to the page count, so the unit's rounding is used
  function automatic logic [LEN_W-1:0] frame_length(int pages);
    int tail = pick(page_random, (pages == 1) ? MIN_FRAME_BYTES : 1, PAGE_BYTES);
    return LEN_W'((pages - 1) * PAGE_BYTES + tail);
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
      desc_bus.valid    <= 1'b0;
    end else begin
      if (lookup_bus.valid && lookup_bus.ready) begin
        key_pending[handle_key[lookup_bus.req.handle]].push_back(int'(lookup_bus.req.handle));
        last_accept_edge = edge_count;
      end
      if (!lookup_bus.valid || lookup_bus.ready) begin
        if (packet_queue.size() > 0 && handle_desc[packet_queue[0].handle] && chance(
                lookup_random, lookup_pct
            )) begin
          lookup_bus.valid <= 1'b1;
          lookup_bus.req   <= packet_queue.pop_front();
        end else begin
          lookup_bus.valid <= 1'b0;
        end
      end

      // A descriptor is written at least one edge ahead of its lookup
      desc_bus.valid <= 1'b0;
      if (desc_queue.size() > 0) begin
        int handle;
        handle = desc_queue.pop_front();
        desc_bus.valid          <= 1'b1;
        desc_bus.handle         <= HANDLE_W'(handle);
        desc_bus.desc           <= '0;
        desc_bus.desc.frame_len <= frame_length(handle_pages[handle]);
        handle_desc[handle] = 1'b1;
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
        engine: done.entry[INDEX_W-1:CELL_BITS],
        cell_index: done.entry[CELL_BITS-1:0],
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
    int          entry;
    completion_t completion;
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
    completion = completions.pop_front();
    entry = int'(completion.entry);
    ref_bus.valid <= 1'b1;
    ref_bus.ref_cell <= '{
        engine: ENGINE_W'(entry / CELL_COUNT),
        cell_index: CELL_W'(entry % CELL_COUNT)
    };
    if (cell_count[entry] <= 0) begin
      fail($sformatf("release of cell %0d at count %0d", entry, cell_count[entry]));
    end
    cell_count[entry]--;
    cell_pages[entry] -= int'(completion.pages);
    cell_releases[entry].push_back(edge_count);
    cell_release_pages[entry].push_back(int'(completion.pages));
    release_edges.push_back(edge_count);
    last_release_edge = edge_count;
    engine_load[entry/CELL_COUNT]--;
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
        ctx_dlv_bus.dlv.engine <= delivery.entry[INDEX_W-1:CELL_BITS];
        ctx_dlv_bus.dlv.cell_index <= delivery.entry[CELL_BITS-1:0];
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
    for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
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
        completions.push_back('{entry: 32'(entry), pages: 32'(handle_pages[handle])});
        free_handle(handle);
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
      pages_free        <= (PAGE_W + 1)'(PAGES);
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
      if (chance(page_random, store_pct)) begin
        store_other = pick(page_random, 0, PAGES - 64);
        store_other = (store_other + pages_held > PAGES) ? PAGES - pages_held : store_other;
      end
      pages_free <= (PAGE_W + 1)'(PAGES - pages_held - store_other);
      free_history.push_back(PAGES - pages_held - store_other);
      if (free_history.size() > LIMIT_WINDOW) begin
        void'(free_history.pop_front());
      end
      if (PAGES - pages_held - store_other < free_low) begin
        free_low = PAGES - pages_held - store_other;
      end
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
    for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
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
`ifndef HD_ROUTED_NETLIST
    for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
      if (cell_pages[entry] != 0 || u_dut.queued[entry] != '0) begin
        fail($sformatf(
             "idle with %0d pages queued in cell %0d, %0d in the model",
             u_dut.queued[entry],
             entry,
             cell_pages[entry]
             ));
      end
    end
`endif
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
    page_random   = SEED * 32'h27D4_EB2F + 5;
    build_keys(SEED);
    for (int handle = 0; handle < HANDLES; handle++) begin
      free_handles.push_back(handle);
      must_drop[handle]    = 1'b0;
      handle_busy[handle]  = 1'b0;
      handle_pages[handle] = 0;
      handle_desc[handle]  = 1'b0;
    end
    for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
      cell_owner[entry] = NONE;
      cell_count[entry] = 0;
      cell_removable[entry] = 1'b0;
      cell_mark[entry] = 1'b0;
      cell_wb_out[entry] = 1'b0;
      cell_loaded[entry] = 1'b0;
      cell_reread_dlv[entry] = 0;
      cell_finish[entry] = 0;
      cell_pages[entry] = 0;
      engine_free_since[entry] = -1000;
    end
    for (int key = 0; key < MAX_KEYS; key++) begin
      key_cell[key]  = NONE;
      key_drops[key] = 0;
      key_udp[key]   = 1'b0;
    end
    for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
      engine_load[engine] = 0;
    end
    reset_unit();
    run_test();
    finish_run();
  end

endmodule
