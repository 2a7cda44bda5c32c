// =============================================================================
// hd_cmgr_tests.svh: stimulus programs of the context manager tests
// =============================================================================

// Included into hd_cmgr_env, whose helpers and scoreboard these use.

// -----------------------------------------------------------------------------
// Shared steps
// -----------------------------------------------------------------------------
task automatic wait_for(string what, ref int counter, input int target, input int limit = 2000);
  for (int step = 0; step < limit; step++) begin
    if (counter >= target) begin
      return;
    end
    @(negedge clk);
  end
  fail($sformatf("timed out waiting for %s (%0d of %0d)", what, counter, target));
endtask

// One packet through its whole life with the neighbours free running
task automatic single_flow(input int key, output int entry);
  int handle;
  send(key, 1'b0, handle);
  expect_task(handle, entry);
endtask

// -----------------------------------------------------------------------------
// Placement, reference cap, R6, DRAINING rejoin, control tasks and pause
// -----------------------------------------------------------------------------
task automatic test_rules();
  int handle;
  int entry;
  int first;
  int target;
  int baseline;

  // Least-loaded placement, ties to the lowest engine
  engine_hold = 1'b1;
  send(0, 1'b0, handle);
  expect_task(handle, first);
  check_equal("first flow engine", first / CELL_COUNT, 0);
  check_equal("first flow cell", first % CELL_COUNT, 0);
  send(2, 1'b0, handle);
  expect_task(handle, entry);
  check_equal("second flow engine", entry / CELL_COUNT, 1);
  send(4, 1'b0, handle);
  expect_task(handle, entry);
  check_equal("third flow engine", entry / CELL_COUNT, 2);
  send(0, 1'b0, handle);
  expect_task(handle, entry);
  check_equal("join of the first flow", entry, first);
  // Key 1 differs from key 0 in one bit
  send(1, 1'b0, handle);
  expect_task(handle, entry);
  check_equal("one-bit neighbour key engine", entry / CELL_COUNT, 3);
  drain();

  // Keys one bit apart in every compare slice take cells of their own
  engine_hold = 1'b1;
  baseline = allocations;
  for (int key = BIT_KEYS; key < MAX_KEYS; key++) begin
    send(key, 1'b0, handle);
    expect_task(handle, entry);
  end
  check_equal("allocations of one-bit neighbours", allocations, baseline + MAX_KEYS - BIT_KEYS);
  drain();

  // Reference cap: 16 references, the 17th packet is dropped
  engine_hold = 1'b1;
  for (int index = 0; index < REF_CAP; index++) begin
    send(6, 1'b0, handle);
    expect_task(handle, entry);
  end
  check_equal("count at the cap", cell_count[entry], REF_CAP);
  baseline = dropped;
  send(6, 1'b0, handle);
  wait_for("the cap drop", dropped, baseline + 1);
  send(6, 1'b0, handle);
  wait_for("the second cap drop", dropped, baseline + 2);

  // A control task at the cap waits for room, then runs once
  baseline = dispatched_controls;
  void'(queue_control(6));
  cycles(60);
  check_equal("control tasks dispatched at the cap", dispatched_controls, baseline);
  bind_hold = 1'b1;
  engine_hold = 1'b0;
  target = completions.size() + 1;
  while (completions.size() < target) begin
    @(negedge clk);
  end
  release_one();
  wait_for("the held control task", dispatched_controls, baseline + 1);
  drain();

  // R6: SYN opens the cell, a SYN joins plainly, the first ACK rereads
  baseline = rereads;
  engine_hold = 1'b1;
  send(8, 1'b1, handle);
  expect_task(handle, first);
  send(8, 1'b1, handle);
  expect_task(handle, entry);
  check_equal("rereads after a SYN join", rereads, baseline);
  send(8, 1'b0, handle);
  expect_task(handle, entry);
  check_equal("rereads after the first ACK", rereads, baseline + 1);
  send(8, 1'b0, handle);
  expect_task(handle, entry);
  check_equal("rereads after the second ACK", rereads, baseline + 1);
  drain();

  // DRAINING rejoin, then a superseded write-back
  baseline  = writebacks;
  done_hold = 1'b1;
  single_flow(10, first);
  wait_for("the first write-back", writebacks, baseline + 1);
  target = allocations;
  single_flow(10, entry);
  check_equal("rejoined cell", entry, first);
  check_equal("allocations on rejoin", allocations, target);
  cycles(40);
  done_hold = 1'b0;
  wait_for("the reissued write-back", writebacks, baseline + 2);
  drain();
  check_equal("write-backs of a rejoined cell", writebacks, baseline + 2);

  // Control first when both inputs are valid
  engine_hold = 1'b1;
  handle = queue_packet(12, 1'b0);
  first = queue_control(14);
  expect_task(first, entry);
  expect_task(handle, entry);
  drain();

  // Pause holds both inputs
  cfg.pause = 1'b1;
  baseline = stat_lookups;
  handle = queue_packet(16, 1'b0);
  void'(queue_control(18));
  cycles(50);
  check_equal("lookups while paused", stat_lookups, baseline);
  cfg.pause = 1'b0;
  expect_task(handle, entry);
  drain();
endtask

// -----------------------------------------------------------------------------
// A packet around the last release of its flow, and around the removal
// -----------------------------------------------------------------------------
task automatic test_last_reference();
  int     handle;
  int     entry;
  int     baseline;
  longint first_release;

  for (int offset = -7; offset <= 7; offset++) begin
    int key = 20 + (offset + 7) * 2;
    bind_hold = 1'b1;
    single_flow(key, entry);
    baseline = completions.size();
    while (completions.size() == 0) begin
      @(negedge clk);
    end
    baseline = writebacks;
    if (offset >= 0) begin
      release_requests++;
      cycles(offset);
      handle = queue_packet(key, 1'b0);
    end else begin
      handle = queue_packet(key, 1'b0);
      cycles(-offset);
      release_requests++;
    end
    while (release_requests != 0) begin
      @(negedge clk);
    end
    first_release = last_release_edge;
    expect_task(handle, entry);
    drain();
    // The release reaches the directory two edges after the port, the task
    // leaves one edge after its commit. A release applied in or before the
    // commit cycle drains the cell first (R1), which costs a second write-back.
    check_equal($sformatf(
                "write-backs with the release %0d edges before the task",
                handle_dispatch_edge[handle] - first_release
                ), writebacks - baseline,
                (first_release + 3 <= handle_dispatch_edge[handle]) ? 2 : 1);
  end

  for (int offset = -7; offset <= 7; offset++) begin
    int key = 60 + (offset + 7) * 2;
    baseline  = writebacks;
    done_hold = 1'b1;
    single_flow(key, entry);
    wait_for("the write-back", writebacks, baseline + 1);
    cycles(4);
    if (offset >= 0) begin
      done_hold = 1'b0;
      cycles(offset);
      handle = queue_packet(key, 1'b0);
    end else begin
      handle = queue_packet(key, 1'b0);
      cycles(-offset);
      done_hold = 1'b0;
    end
    expect_task(handle, entry);
    drain();
  end
endtask

// -----------------------------------------------------------------------------
// A second packet while the first waits for its context; a stalled flow table
// -----------------------------------------------------------------------------
task automatic test_waiting_context();
  int handle;
  int first;
  int entry;
  int baseline;

  dlv_hold = 1'b1;
  baseline = allocations;
  send(100, 1'b0, handle);
  expect_task(handle, first);
  send(100, 1'b0, handle);
  expect_task(handle, entry);
  send(100, 1'b0, handle);
  expect_task(handle, entry);
  check_equal("joined while pending", entry, first);
  check_equal("allocations while pending", allocations, baseline + 1);
  cycles(60);
  check_equal("tasks run baseline the context", completions.size(), 0);
  dlv_hold = 1'b0;
  drain();

  // The flow table stalls: lookups wait, nothing is lost
  ftab_hold = 1'b1;
  baseline  = stat_lookups;
  for (int key = 120; key < 140; key++) begin
    void'(queue_packet(key, 1'b0));
  end
  cycles(200);
  if (stat_lookups - baseline > 8) begin
    fail($sformatf("%0d lookups committed behind a stalled flow table", stat_lookups - baseline));
  end
  if (packet_queue.size() == 0) begin
    fail("every lookup was accepted behind a stalled flow table");
  end
  ftab_hold = 1'b0;
  drain();
endtask

// -----------------------------------------------------------------------------
// DR-2: a write-back held at the port while the flow rejoins and releases
// -----------------------------------------------------------------------------
task automatic test_superseded_writeback();
  int entry;
  int first;
  int baseline;

  baseline = writebacks;
  wb_hold  = 1'b1;
  single_flow(200, first);
  cycles(40);
  single_flow(200, entry);
  check_equal("rejoin behind a held write-back", entry, first);
  cycles(40);
  wb_hold = 1'b0;
  wait_for("the superseded write-backs", writebacks, baseline + 2);
  drain();
  check_equal("write-backs after a superseded one", writebacks, baseline + 2);
  single_flow(200, entry);
  drain();

  // Throttled write-back path under random traffic on few flows
  wb_ready_pct = 15;
  done_delay_min = 1;
  done_delay_max = 80;
  run_min = 1;
  run_max = 12;
  release_pct = 70;
  random_traffic(6000, 4, 210, 50, 0);
  drain();
endtask

// -----------------------------------------------------------------------------
// Every cell in use: the next new flow waits for a cell to leave
// -----------------------------------------------------------------------------
task automatic test_full_directory();
  int handle;
  int entry;
  int baseline;

  engine_hold = 1'b1;
  for (int key = 0; key < ENTRY_COUNT; key++) begin
    send(key, 1'b0, handle);
    expect_task(handle, entry);
    check_equal("engine of an even fill", entry / CELL_COUNT, key % ENGINE_COUNT);
  end
  baseline = stat_lookups;
  handle   = queue_packet(ENTRY_COUNT, 1'b0);
  cycles(100);
  check_equal("lookups with no free cell", stat_lookups, baseline);
  engine_hold = 1'b0;
  expect_task(handle, entry, 2000);
  drain();
endtask

// -----------------------------------------------------------------------------
// Cases from the protocol models
// -----------------------------------------------------------------------------
// Cases 1 and 2: two or three lookups of one flow close behind each other,
// with releases and the first write-back done swept across their commits.
// Case 3: rejoins and releases, 16 and 17 of them, while one write-back waits.
task automatic test_model_cases();
  int entry;
  int first;
  int baseline;
  int key = 400;

  dlv_delay_min = 0;
  dlv_delay_max = 0;
  run_min = 1;
  run_max = 1;
  for (int lookups = 2; lookups <= 3; lookups++) begin
    for (int gap = 2; gap <= 9; gap++) begin
      for (int delay = 1; delay <= 10; delay++) begin
        done_delay_min = delay;
        done_delay_max = delay;
        void'(queue_packet(key, 1'b0));
        for (int index = 1; index < lookups; index++) begin
          cycles(gap);
          void'(queue_packet(key, 1'b0));
        end
        drain();
        key = key ^ 1;
      end
    end
  end

  done_delay_min = 1;
  done_delay_max = 1;
  for (int rounds = 16; rounds <= 17; rounds++) begin
    baseline = writebacks;
    wb_hold  = 1'b1;
    single_flow(key, first);
    cycles(10);
    for (int round = 0; round < rounds; round++) begin
      single_flow(key, entry);
      check_equal("rejoin while the write-back waits", entry, first);
      cycles(6);
    end
    check_equal("write-backs taken while the port is held", writebacks, baseline);
    wb_hold = 1'b0;
    wait_for("the superseded write-backs", writebacks, baseline + 2);
    drain();
    check_equal("write-backs after many rejoins", writebacks, baseline + 2);
  end
endtask

// -----------------------------------------------------------------------------
// Page limit: flows faster than their lane against flows within it
// -----------------------------------------------------------------------------
localparam int ATTACK_FLOWS = 4;
localparam int ATTACK_KEY = 430;
localparam int LANE_FLOWS = 19;
localparam int LANE_KEY = 440;
localparam int JUMBO_PAGES = 36;

function automatic int attack_key(int flow);
  return ATTACK_KEY + 2 * flow;
endfunction

function automatic int lane_key(int flow);
  return LANE_KEY + 2 * flow;
endfunction

// Queue a packet, waiting while the store or the handles are used up
task automatic push_packet(input int key, output int handle);
  handle = queue_packet(key, 1'b0);
  while (handle == NONE) begin
    @(negedge clk);
    handle = queue_packet(key, 1'b0);
  end
endtask

task automatic wait_accepted();
  while (packet_queue.size() != 0 || desc_queue.size() != 0
         || (lookup_bus.valid && !lookup_bus.ready)) begin
    @(negedge clk);
  end
  cycles(12);
endtask

task automatic check_no_drops(string what, int handles[$]);
  foreach (handles[index]) begin
    if (!handle_dispatched[handles[index]]) begin
      fail($sformatf("%s: handle %0d of key %0d was not admitted", what, handles[index],
                     handle_key[handles[index]]));
    end
  end
endtask

task automatic test_page_limit();
  int handle;
  int baseline;
  int attack_cells[ATTACK_FLOWS];
  int admitted[$];
  int attack_pages;
  int lane_drops;
  int next_lane[LANE_FLOWS];
  int next_attack[ATTACK_FLOWS];
  int lane_sent;

  // Four flows push 36-page frames with no task running: each is held to its
  // share of the free pages, well below the reference cap
  frame_pages = JUMBO_PAGES;
  engine_hold = 1'b1;
  for (int round = 0; round < 12; round++) begin
    for (int flow = 0; flow < ATTACK_FLOWS; flow++) begin
      push_packet(attack_key(flow), handle);
    end
  end
  wait_accepted();
  attack_pages = 0;
  for (int flow = 0; flow < ATTACK_FLOWS; flow++) begin
    int entry = key_cell[attack_key(flow)];
    attack_cells[flow] = entry;
    attack_pages += cell_pages[entry];
    if (key_drops[attack_key(flow)] == 0) begin
      fail($sformatf("attack flow %0d never reached its page limit", flow));
    end
    if (cell_count[entry] >= REF_CAP || cell_pages[entry] > limit_of(PAGES)) begin
      fail($sformatf("attack flow %0d holds %0d references and %0d pages", flow,
                     cell_count[entry], cell_pages[entry]));
    end
  end
  check_equal("reference cap drops of the attack flows", cap_drops, 0);
  $display("attack flows hold %0d pages, %0d pages free", attack_pages, PAGES - pages_held);

  // Flows within their share are admitted beside them: two frames each for
  // some, one frame for many new ones. They arrive one at a time, as frames
  // of this size do at line rate.
  for (int flow = 0; flow < LANE_FLOWS; flow++) begin
    for (int frame = 0; frame < ((flow < 6) ? 2 : 1); frame++) begin
      push_packet(lane_key(flow), handle);
      admitted.push_back(handle);
      wait_accepted();
    end
  end
  check_no_drops("a flow within its share", admitted);
  $display("beside them %0d frames of other flows, %0d pages free", admitted.size(),
           PAGES - pages_held);

  // The attack flows stay capped
  baseline = page_drops;
  for (int flow = 0; flow < ATTACK_FLOWS; flow++) begin
    push_packet(attack_key(flow), handle);
  end
  wait_accepted();
  check_equal("page limit drops of capped flows", page_drops, baseline + ATTACK_FLOWS);
  drain();

  // Steady state: a task runs for 300 cycles, which stands for the 21 us a
  // lane takes on a jumbo frame. The attack flows send three times faster
  // than that and the lane flows slower, so only the attack flows lose frames.
  run_min = 300;
  run_max = 300;
  lane_drops = 0;
  lane_sent = 0;
  free_low = PAGES;
  for (int flow = 0; flow < LANE_FLOWS; flow++) begin
    next_lane[flow] = 400 + flow * 21;
  end
  for (int flow = 0; flow < ATTACK_FLOWS; flow++) begin
    next_attack[flow] = flow * 25;
  end
  baseline = page_drops;
  for (int key = 0; key < MAX_KEYS; key++) begin
    key_drops[key] = 0;
  end
  for (int step = 0; step < 16000; step++) begin
    @(negedge clk);
    for (int flow = 0; flow < ATTACK_FLOWS; flow++) begin
      if (step == next_attack[flow]) begin
        push_packet(attack_key(flow), handle);
        next_attack[flow] = step + 100;
      end
    end
    for (int flow = 0; flow < LANE_FLOWS; flow++) begin
      if (step == next_lane[flow]) begin
        push_packet(lane_key(flow), handle);
        lane_sent++;
        next_lane[flow] = step + 400;
      end
    end
  end
  drain();
  for (int flow = 0; flow < LANE_FLOWS; flow++) begin
    lane_drops += key_drops[lane_key(flow)];
  end
  check_equal("drops of the flows within their lanes", lane_drops, 0);
  if (page_drops - baseline < ATTACK_FLOWS * 40) begin
    fail($sformatf("%0d page limit drops of the attack flows", page_drops - baseline));
  end
  if (free_low < 600) begin
    fail($sformatf("free pages fell to %0d under the attack", free_low));
  end
  $display("lanes: %0d frames sent, %0d page limit drops, %0d pages free at least",
           lane_sent, page_drops - baseline, free_low);
endtask

// -----------------------------------------------------------------------------
// Random traffic against the scoreboard
// -----------------------------------------------------------------------------
task automatic random_traffic(int length, int keys, int first_key, int packet_pct, int control_pct);
  for (int step = 0; step < length; step++) begin
    @(negedge clk);
    if (packet_queue.size() < 4 && chance(test_random, packet_pct)) begin
      int key = first_key + pick(test_random, 0, keys - 1);
      void'(queue_packet(key, chance(test_random, 15)));
    end
    if (control_queue.size() == 0 && chance(test_random, control_pct)) begin
      void'(queue_control(first_key + pick(test_random, 0, keys - 1)));
    end
    if (chance(test_random, 1)) begin
      cfg.pause = !cfg.pause && chance(test_random, 30);
    end
  end
  cfg.pause = 1'b0;
endtask

task automatic run_random_test(int keys, int long_share);
  long_pct       = long_share;
  store_pct      = 1;
  lookup_pct     = 80;
  ctx_ready_pct  = 70;
  dlv_delay_min  = 2;
  dlv_delay_max  = 40;
  run_min        = 1;
  run_max        = 30;
  release_pct    = 60;
  wb_ready_pct   = 50;
  done_delay_min = 1;
  done_delay_max = 40;
  drop_ready_pct = 70;
  random_traffic(20000, keys, 300, 60, 2);
  store_pct   = 0;
  store_other = 0;
  drain();
  if ((keys <= 8 && cap_drops == 0) || page_drops == 0 || allocations < 50 || joins < 1000
      || writebacks < 50) begin
    fail("random traffic missed drops, allocations, joins or write-backs");
  end
endtask

// -----------------------------------------------------------------------------
// Selection
// -----------------------------------------------------------------------------
// -----------------------------------------------------------------------------
// UDP flows beside TCP flows: each context request carries its flow's protocol
// -----------------------------------------------------------------------------
task automatic test_udp();
  int handle;
  int entry;
  int baseline = allocations;

  for (int key = 200; key < 208; key++) begin
    key_udp[key] = key[1];
  end
  for (int round = 0; round < 3; round++) begin
    for (int key = 200; key < 208; key++) begin
      send(key, 1'b0, handle);
      expect_task(handle, entry);
    end
    drain();
  end
  check_equal("allocations of eight flows in three rounds", allocations - baseline, 24);
endtask

// -----------------------------------------------------------------------------
// Page limit dropping a lookup that pinned a DRAINING cell
// -----------------------------------------------------------------------------
// The case needs a write-back done to reach the cell, with no reference held,
// while a lookup that matched it is in resolve or commit, and the page limit
// to drop that lookup. The monitor counts it from the unit's own stage and
// directory signals.
int drain_drops = 0;
int met_cell = NONE;
longint met_edge = 0;

`ifndef HD_ROUTED_NETLIST
always @(posedge clk) begin
  if (rst_n) begin
    if (u_dut.stage_commit && u_dut.commit_drop && int'(u_dut.commit_index) == met_cell
        && edge_count - met_edge <= 1) begin
      drain_drops++;
    end
    if (u_dut.done_valid && u_dut.count[u_dut.done_index] == '0
        && u_dut.pinned[u_dut.done_index]) begin
      met_cell = int'(u_dut.done_index);
      met_edge = edge_count;
    end
  end
end
`endif

task automatic wait_completion(string what);
  for (int step = 0; step < 200; step++) begin
    if (completions.size() != 0) begin
      return;
    end
    @(negedge clk);
  end
  fail($sformatf("timed out waiting for %s", what));
endtask

task automatic test_drain_drop();
  int handle;
  int first;
  int entry;
  int baseline;
  int key = 300;

  // Sixteen pages free give a share of two pages, below every frame, so a
  // frame may join only a cell that holds no pages
  frame_pages = 4;
  store_other = PAGES - 16;
  for (int release_at = 0; release_at < 10; release_at++) begin
    for (int done_at = 0; done_at < 12; done_at++) begin
      bind_hold = 1'b1;
      done_hold = 1'b1;

      // The first frame opens the cell, and its return starts a write-back
      // whose done is held back
      send(key, 1'b0, handle);
      expect_task(handle, first);
      wait_completion("the first completion");
      baseline = writebacks;
      release_one();
      wait_for("the first write-back", writebacks, baseline + 1);
      cycles(8);

      // The second frame rejoins the DRAINING cell and runs
      send(key, 1'b0, handle);
      expect_task(handle, entry);
      check_equal("rejoined cell", entry, first);
      wait_completion("the second completion");
      cycles(4);

      // The third frame's lookup meets the second frame's return and the
      // first write-back's done at offsets that step across the pipeline
      handle = queue_packet(key, 1'b0);
      for (int step = 0; step < 24; step++) begin
        if (step == release_at) begin
          release_requests++;
        end
        if (step == done_at) begin
          done_hold = 1'b0;
        end
        @(negedge clk);
      end

      // The cell must be written with the second frame's context and leave
      drain(5000);
    end
  end
`ifndef HD_ROUTED_NETLIST
  $display("%0d page limit drops of a lookup that pinned a DRAINING cell", drain_drops);
  if (drain_drops == 0) begin
    fail("no lookup that pinned a DRAINING cell met its done and was dropped");
  end
`endif
  store_other = 0;
  frame_pages = 0;
endtask

task automatic run_test();
  case (TEST)
    "cmgr_rules":           test_rules();
    "cmgr_last_reference":  test_last_reference();
    "cmgr_waiting_context": test_waiting_context();
    "cmgr_superseded_wb":   test_superseded_writeback();
    "cmgr_full":            test_full_directory();
    "cmgr_model_cases":     test_model_cases();
    "cmgr_page_limit":      test_page_limit();
    "cmgr_udp":             test_udp();
    "cmgr_drain_drop":      test_drain_drop();
    "cmgr_random_dense":    run_random_test(6, 10);
    "cmgr_random_wide":     run_random_test(40, 40);
    default:                fail($sformatf("no test named %s", TEST));
  endcase
endtask
