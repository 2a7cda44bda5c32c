// =============================================================================
// tb_age_clear.sv: table clear against block responses in its cycle
// =============================================================================

// The testbench plays the visits and the timer port of the wheel. In most
// rounds one block read is held back, a walk read or a pop of the free chain,
// and its response is placed from two cycles before to two cycles after a
// table clear. In the others the clear comes in the cycle of a pop's start
// or up to two cycles after it. The clear must end 4,096 cycles after it
// starts and ticks must resume. No entry from before the clear may come out
// after it, entries armed after it must come back, and a pop started in or
// after the clear's cycle must take a block pushed to the chain since.
module tb_age_clear;
  import hd_pkg::*;

  localparam string TEST = "age_clear";
  localparam int NS_PER_CYCLE = 10;
  localparam int TICK = 2000;
  localparam int WALKS = 8;
  localparam int WALK_W = $clog2(WALKS);
  localparam int COUNT_W = TIMER_BLOCK_W + 3;
  localparam int CLEAR_CYCLES = WHEEL_TICKS;
  // The clear waits for reads still in flight, which the memory model
  // answers within 16 cycles
  localparam int CLEAR_SLACK = 64;
  localparam int STUCK_CYCLES = 40_000;
  localparam int TICK_CYCLES = TICK / NS_PER_CYCLE;
  localparam longint WATCHDOG_CYCLES = 1_000_000;

  // A list of more blocks than the recycle FIFO of the wheel holds (512)
  // spills the rest to the free chain when its tick is walked
  localparam int SPILL_ENTRIES = 3_850;
  localparam int SPILL_DISTANCE = 40;
  // Appends to a far tick use up the recycled blocks, and the next spare is
  // then popped from the chain
  localparam int POP_ENTRIES_MAX = 5_000;
  localparam int POP_DISTANCE = 2_000;
  localparam int WALK_ENTRIES = 40;
  localparam int RESUME_ENTRIES = 20;

  typedef enum int {
    READ_WALK,
    READ_CHAIN
  } read_kind_e;

  typedef enum int {
    WALK_RESPONSE,
    POP_RESPONSE,
    POP_START
  } round_e;

  logic clk = 1'b0;
  logic rst_n;
  longint cycle = 0;
  int errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("RESULT: FAIL %s watchdog", TEST);
      $finish;
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors < 30) $display("ERROR %s: %s (cycle %0d)", TEST, message, cycle);
  endfunction

  // ---------------------------------------------------------------------------
  // Wheel
  // ---------------------------------------------------------------------------

  logic            [         TIME_W-1:0] time_ns = 64'd1_000_000;
  logic                                  clear;
  logic                                  clear_busy;
  logic            [         TICK_W-1:0] position;
  logic                                  fire;
  logic                                  arm_valid;
  logic                                  arm_ready;
  logic            [         TICK_W-1:0] arm_base;
  logic            [         TICK_W-1:0] arm_distance;
  hd_timer_entry_t                       arm_entry;
  logic                                  stat_lost;
  logic                                  entry_valid;
  logic                                  entry_open;
  logic                                  entry_ready;
  hd_timer_entry_t                       entry;
  logic            [            WALKS:0] walking;
  logic                                  line_valid;
  logic                                  line_ready;
  // With a line base of 0 the line address is the block
  logic            [HBM_LINE_ADDR_W-1:0] line_block;
  logic            [         LINE_W-1:0] line_data;
  logic                                  push_valid;
  logic                                  push_ready;
  logic            [  TIMER_BLOCK_W-1:0] push_block;
  hd_timer_link_t                        push_link;
  logic                                  walk_read_valid;
  logic                                  walk_read_ready;
  logic            [  TIMER_BLOCK_W-1:0] walk_read_block;
  logic            [         WALK_W-1:0] walk_read_walk;
  logic                                  walk_rsp_valid;
  logic            [         WALK_W-1:0] walk_rsp_walk = '0;
  logic            [         LINE_W-1:0] walk_rsp_data = '0;
  logic                                  chain_read_valid;
  logic                                  chain_read_ready;
  logic            [  TIMER_BLOCK_W-1:0] chain_read_block;
  logic                                  chain_rsp_valid;
  hd_timer_link_t                        chain_rsp_link = '0;
  logic                                  unreadable;

  // The fire time and the entry count are not checked here
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [         TIME_W-1:0] fire_time;
  logic            [                4:0] entry_count;
  logic            [        COUNT_W-1:0] unreadable_lost;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) time_ns <= time_ns + NS_PER_CYCLE;

  hd_age_wheel #(
      .WALKS(WALKS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .time_ns         (time_ns),
      .tick_ns         (32'(TICK)),
      .line_base       ('0),
      .line_high_next  ('0),
      .clear           (clear),
      .clear_busy      (clear_busy),
      .position        (position),
      .fire_time       (fire_time),
      .fire            (fire),
      .arm_valid       (arm_valid),
      .arm_ready       (arm_ready),
      .arm_drop        (1'b0),
      .arm_base        (arm_base),
      .arm_distance    (arm_distance),
      .arm_entry       (arm_entry),
      .stat_lost       (stat_lost),
      .entry_valid     (entry_valid),
      .entry_ready     (entry_ready),
      .entry           (entry),
      .entry_count     (entry_count),
      .walking         (walking),
      .line_valid      (line_valid),
      .line_ready      (line_ready),
      .line_address    (line_block),
      .line_data       (line_data),
      .push_valid      (push_valid),
      .push_ready      (push_ready),
      .push_block      (push_block),
      .push_link       (push_link),
      .walk_read_valid (walk_read_valid),
      .walk_read_ready (walk_read_ready),
      .walk_read_block (walk_read_block),
      .walk_read_walk  (walk_read_walk),
      .walk_rsp_valid  (walk_rsp_valid),
      .walk_rsp_walk   (walk_rsp_walk),
      .walk_rsp_error  (1'b0),
      .walk_rsp_data   (walk_rsp_data),
      .chain_read_valid(chain_read_valid),
      .chain_read_ready(chain_read_ready),
      .chain_read_block(chain_read_block),
      .chain_rsp_valid (chain_rsp_valid),
      .chain_rsp_error (1'b0),
      .chain_rsp_link  (chain_rsp_link),
      .unreadable      (unreadable),
      .unreadable_lost (unreadable_lost)
  );

  // ---------------------------------------------------------------------------
  // Timer region model
  // ---------------------------------------------------------------------------

  typedef struct {
    longint            due;
    read_kind_e        kind;
    logic [WALK_W-1:0] walk;
    logic [LINE_W-1:0] data;
  } response_t;

  logic       [LINE_W-1:0] blocks               [int];
  response_t               responses            [$];

  // One read of the chosen kind is held back and answered in held_cycle
  bit                      hold_armed = 1'b0;
  read_kind_e              hold_kind;
  bit                      held = 1'b0;
  response_t               held_response;
  longint                  held_cycle = -1;
  longint                  held_answered = -1;
  int                      chain_pushes = 0;

  // Blocks pushed to the chain since the last clear
  bit                      pushed               [int];
  longint                  clear_cycle = -1;
  bit                      pop_was_valid = 1'b0;

  function automatic logic [LINE_W-1:0] block_line(int block);
    if (blocks.exists(block)) return blocks[block];
    return '0;
  endfunction

  // Requests: writes land before the reads of the same edge
  always @(posedge clk) begin
    if (!rst_n) begin
      pushed.delete();
      pop_was_valid = 1'b0;
    end else begin
      // A push in the clear's cycle is not on the chain
      if (clear) begin
        pushed.delete();
        clear_cycle = cycle;
      end else if (push_valid && push_ready) begin
        pushed[int'(push_block)] = 1'b1;
      end

      // A pop shows as a rise of the read's valid in the cycle after its start
      if (chain_read_valid && !pop_was_valid && clear_cycle >= 0 && cycle - 1 >= clear_cycle) begin
        if (!pushed.exists(int'(chain_read_block))) begin
          fail($sformatf(
               "pop of block %0d started %0d cycles after the clear, not pushed since",
               chain_read_block,
               cycle - 1 - clear_cycle
               ));
        end
      end
      pop_was_valid = chain_read_valid;

      if (line_valid && line_ready) blocks[int'(line_block)] = line_data;
      if (push_valid && push_ready) begin
        logic [LINE_W-1:0] value;
        value = block_line(int'(push_block));
        value[63:0] = push_link;
        blocks[int'(push_block)] = value;
        chain_pushes++;
      end
      if (walk_read_valid && walk_read_ready) begin
        response_t response;
        response.due  = cycle + $urandom_range(4, 16);
        response.kind = READ_WALK;
        response.walk = walk_read_walk;
        response.data = block_line(int'(walk_read_block));
        if (hold_armed && hold_kind == READ_WALK) begin
          hold_armed = 1'b0;
          held = 1'b1;
          held_response = response;
        end else begin
          responses.push_back(response);
        end
      end
      if (chain_read_valid && chain_read_ready) begin
        response_t response;
        response.due  = cycle + $urandom_range(4, 16);
        response.kind = READ_CHAIN;
        response.walk = '0;
        response.data = block_line(int'(chain_read_block));
        if (hold_armed && hold_kind == READ_CHAIN) begin
          hold_armed = 1'b0;
          held = 1'b1;
          held_response = response;
        end else begin
          responses.push_back(response);
        end
      end
    end
  end

  // Responses, one a cycle as on the shared port; the held one takes its cycle
  always @(negedge clk) begin
    response_t response;
    bit        found;
    line_ready       = $urandom_range(99) < 80;
    push_ready       = $urandom_range(99) < 80;
    walk_read_ready  = $urandom_range(99) < 80;
    chain_read_ready = $urandom_range(99) < 80;
    walk_rsp_valid   = 1'b0;
    chain_rsp_valid  = 1'b0;
    found            = 1'b0;
    if (!rst_n) begin
      responses.delete();
      held = 1'b0;
    end else if (held && cycle == held_cycle) begin
      response      = held_response;
      found         = 1'b1;
      held          = 1'b0;
      held_answered = cycle;
    end else begin
      for (int index = 0; index < responses.size(); index++) begin
        if (responses[index].due <= cycle) begin
          response = responses[index];
          responses.delete(index);
          found = 1'b1;
          break;
        end
      end
    end
    if (found) begin
      walk_rsp_valid  = response.kind == READ_WALK;
      chain_rsp_valid = response.kind == READ_CHAIN;
      walk_rsp_walk   = response.walk;
      walk_rsp_data   = response.data;
      chain_rsp_link  = response.data[63:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Arms and entries
  // ---------------------------------------------------------------------------

  typedef struct {
    hd_timer_entry_t   entry;
    logic [TICK_W-1:0] base;
    logic [TICK_W-1:0] distance;
  } arm_t;

  arm_t arms[$];
  bit armed[int];
  bit dropped[int];
  int serial = 0;
  int taken = 0;
  int lost = 0;
  int unreadable_events = 0;
  int fires = 0;

  function automatic void arm(logic [TICK_W-1:0] base, logic [TICK_W-1:0] distance);
    arm_t request;
    serial++;
    request.entry = '{flow_id: FLOW_ID_W'(serial), spare: '0, slot: SLOT_W'(serial)};
    request.base = base;
    request.distance = distance;
    arms.push_back(request);
    armed[serial] = 1'b1;
  endfunction

  always @(negedge clk) begin
    arm_valid    = rst_n && arms.size() != 0;
    arm_base     = arms.size() != 0 ? arms[0].base : '0;
    arm_distance = arms.size() != 0 ? arms[0].distance : '0;
    arm_entry    = arms.size() != 0 ? arms[0].entry : '0;
    entry_open   = $urandom_range(99) < 90;
  end

  // The visits take no entry in the cycle of a clear
  assign entry_ready = entry_open && !clear;

  always @(posedge clk) begin
    if (rst_n) begin
      if (arm_valid && arm_ready) void'(arms.pop_front());
      if (entry_valid && entry_ready) begin
        int flow;
        flow = int'(entry.flow_id);
        taken++;
        if (dropped.exists(flow)) begin
          fail($sformatf("entry %0d armed before the clear came out after it", flow));
        end else if (!armed.exists(flow)) begin
          fail($sformatf("entry %0d never armed", flow));
        end else begin
          armed.delete(flow);
        end
      end
      if (stat_lost) lost++;
      if (unreadable) unreadable_events++;
      if (fire) fires++;
    end
  end

  // ---------------------------------------------------------------------------
  // Rounds
  // ---------------------------------------------------------------------------

  task automatic wait_arms();
    while (arms.size() != 0) @(negedge clk);
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    repeat (6) @(negedge clk);
    arms.delete();
    foreach (armed[flow]) dropped[flow] = 1'b1;
    armed.delete();
    rst_n = 1'b1;
    while (clear_busy) @(negedge clk);
  endtask

  // A list of WALK_ENTRIES entries, whose first block read is held
  task automatic setup_walk();
    logic [TICK_W-1:0] base;
    int                waited;
    hold_armed = 1'b1;
    hold_kind  = READ_WALK;
    base       = position;
    for (int index = 0; index < WALK_ENTRIES; index++) arm(base, 3);
    wait_arms();
    for (waited = 0; waited < 5 * TICK_CYCLES && !held; waited++) @(negedge clk);
    if (!held) fail("no walk read issued");
  endtask

  // A list of more blocks than the recycle FIFO holds, walked
  task automatic setup_spill();
    logic [TICK_W-1:0] base;
    int                pushes;
    int                waited;
    pushes = chain_pushes;
    base   = position;
    for (int index = 0; index < SPILL_ENTRIES; index++) arm(base, SPILL_DISTANCE);
    wait_arms();
    for (waited = 0; waited < 60 * TICK_CYCLES; waited++) begin
      if (walking == '0 && armed.size() == 0) break;
      @(negedge clk);
    end
    if (armed.size() != 0) fail($sformatf("%0d spilled entries never came out", armed.size()));
    repeat (20) @(negedge clk);
    if (chain_pushes == pushes) fail("no block spilled to the free chain");
  endtask

  // Appends until a pop of the chain is issued, which is held
  task automatic setup_pop_response();
    logic [TICK_W-1:0] base;
    setup_spill();
    hold_armed = 1'b1;
    hold_kind  = READ_CHAIN;
    base       = position;
    for (int index = 0; index < POP_ENTRIES_MAX && !held; index++) begin
      arm(base, POP_DISTANCE);
      wait_arms();
    end
    repeat (100) begin
      if (held) break;
      @(negedge clk);
    end
    if (!held) fail("no pop of the free chain issued");
  endtask

  // Appends until a pop of the chain starts; returns in the cycle of its start
  task automatic setup_pop_start();
    logic [TICK_W-1:0] base;
    bit                found;
    setup_spill();
    base  = position;
    found = 1'b0;
    for (int waited = 0; waited < 4 * POP_ENTRIES_MAX && !found; waited++) begin
      if (arms.size() == 0) arm(base, POP_DISTANCE);
      @(negedge clk);
      found = u_dut.chain_take;
    end
    if (!found) fail("no pop of the free chain started");
  endtask

  task automatic round(round_e kind, int offset);
    longint start;
    longint ended;
    int     fires_before;
    int     waited;
    string  label;

    label = $sformatf("%s %0d cycles from the clear", kind.name(),
                      kind == POP_START ? -offset : offset);

    // Clear in cycle start, and the held response in start + offset or the
    // pop's start in start - offset
    if (kind == POP_START) begin
      setup_pop_start();
      start = cycle + offset;
    end else begin
      if (kind == WALK_RESPONSE) setup_walk();
      else setup_pop_response();
      @(negedge clk);
      start      = cycle + 8;
      held_cycle = start + offset;
    end
    while (cycle != start) @(negedge clk);
    clear = 1'b1;
    arms.delete();
    foreach (armed[flow]) dropped[flow] = 1'b1;
    armed.delete();
    @(negedge clk);
    clear = 1'b0;

    while (clear_busy && cycle - start < STUCK_CYCLES) @(negedge clk);
    ended = cycle;
    if (kind != POP_START && held_answered - start != offset) begin
      fail($sformatf("%s: response %0d cycles from it", label, held_answered - start));
    end
    if (clear_busy) begin
      fail($sformatf("%s: CLEAR_BUSY still set %0d cycles later", label, STUCK_CYCLES));
      do_reset();
      return;
    end
    if (ended - start < CLEAR_CYCLES || ended - start > CLEAR_CYCLES + CLEAR_SLACK) begin
      fail($sformatf("%s: clear ended after %0d cycles", label, ended - start));
    end

    // Ticks resume, and entries armed now come back at their tick
    fires_before = fires;
    for (waited = 0; waited < 3 * TICK_CYCLES && fires == fires_before; waited++) begin
      @(negedge clk);
    end
    if (fires == fires_before) begin
      fail($sformatf("%s: no tick after the clear", label));
    end
    for (int index = 0; index < RESUME_ENTRIES; index++) arm(position, 2);
    wait_arms();
    for (waited = 0; waited < 6 * TICK_CYCLES && armed.size() != 0; waited++) @(negedge clk);
    if (armed.size() != 0) begin
      fail($sformatf("%s: %0d entries armed after the clear lost", label, armed.size()));
    end
    $display("%s: %s, clear ended after %0d cycles", TEST, label, ended - start);
  endtask

  initial begin
    void'($urandom(71));
    clear = 1'b0;
    rst_n = 1'b0;
    repeat (6) @(negedge clk);
    rst_n = 1'b1;
    while (clear_busy) @(negedge clk);

    for (int offset = -2; offset <= 2; offset++) round(WALK_RESPONSE, offset);
    for (int offset = -2; offset <= 2; offset++) round(POP_RESPONSE, offset);
    for (int offset = 0; offset <= 2; offset++) round(POP_START, offset);

    if (lost != 0) fail($sformatf("%0d entries found no block", lost));
    if (unreadable_events != 0) fail($sformatf("%0d unreadable block events", unreadable_events));
    $display("%s: %0d entries armed, %0d taken, %0d blocks spilled to the free chain", TEST,
             serial, taken, chain_pushes);
    if (errors == 0) begin
      $display("RESULT: PASS %s", TEST);
    end else begin
      $display("RESULT: FAIL %s %0d errors", TEST, errors);
    end
    $finish;
  end

endmodule
