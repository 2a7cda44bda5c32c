// =============================================================================
// tb_age_tail.sv: tail blocks of the timer wheel
// =============================================================================

// The testbench plays the visits and the timer port of the wheel, and keeps
// the timer region as a map of whole lines. Every armed entry must come out
// exactly once, after the fire of the tick it was placed at, and every line
// write must be a whole block of seven entries armed at that tick. A tick's
// tail entries are never read from memory, so each block read must find a
// block written before, and a block is read once per write.
//
//   age_tail_fire   ticks of 1 to 20 entries, one tick at a time, with the
//                   line writes and block reads of each counted
//   age_tail_flood  entries armed at the insert rate of minimum-size frames
//                   over 40 ticks, with the line writes per entry measured
//   age_tail_clear  a table clear with partly filled tails on 300 ticks and
//                   a fired tail waiting in the walks
//   age_tail_race   the append that completes a tail block meets the detach
//                   of its tick in every stage of the head pipeline
module tb_age_tail #(
    parameter string TEST = "age_tail_fire"
);
  import hd_pkg::*;

  localparam int NS_PER_CYCLE = 10;
  localparam int TICK = 2000;
  localparam int TICK_CYCLES = TICK / NS_PER_CYCLE;
  localparam int WALKS = 8;
  localparam int WALK_W = $clog2(WALKS);
  localparam int COUNT_W = TIMER_BLOCK_W + 3;
  localparam int ENTRIES = TIMER_BLOCK_ENTRIES;
  localparam longint WATCHDOG_CYCLES = 2_000_000;

  // The insert rate of minimum-size frames at line rate, per cycle
  localparam int FLOOD_PERCENT = 35;
  localparam int FLOOD_ENTRIES = 30_000;
  localparam int FLOOD_SPREAD = 40;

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
  // Arms and entries
  // ---------------------------------------------------------------------------

  typedef struct {
    hd_timer_entry_t   entry;
    logic [TICK_W-1:0] base;
    logic [TICK_W-1:0] distance;
  } arm_t;

  arm_t   arms              [$];
  int     arm_percent = 100;
  bit     arm_open;
  int     serial = 0;

  // Entries taken by the wheel: placed tick and cycle of the take
  int     placed            [int];
  longint taken_at          [int];
  bit     dropped           [int];
  longint fired_at          [int];
  int     armed_total = 0;
  int     out_total = 0;
  int     lost = 0;
  int     fires = 0;

  function automatic int arm(logic [TICK_W-1:0] base, logic [TICK_W-1:0] distance);
    arm_t request;
    serial++;
    request.entry = '{flow_id: FLOW_ID_W'(serial), spare: '0, slot: SLOT_W'(serial)};
    request.base = base;
    request.distance = distance;
    arms.push_back(request);
    return serial;
  endfunction

  always @(negedge clk) begin
    arm_open     = $urandom_range(99) < arm_percent;
    arm_valid    = rst_n && arm_open && arms.size() != 0;
    arm_base     = arms.size() != 0 ? arms[0].base : '0;
    arm_distance = arms.size() != 0 ? arms[0].distance : '0;
    arm_entry    = arms.size() != 0 ? arms[0].entry : '0;
    entry_open   = $urandom_range(99) < 90;
  end

  // The visits take no entry in the cycle of a clear
  assign entry_ready = entry_open && !clear;

  // An arm that the wheel has passed meanwhile goes to the next tick
  function automatic logic [TICK_W-1:0] tick_of(arm_t request);
    logic [TICK_W-1:0] behind;
    behind = position - request.base;
    return (request.distance > behind) ? request.base + request.distance : position + 1'b1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && !clear) begin
      if (arm_valid && arm_ready) begin
        arm_t request;
        request = arms.pop_front();
        placed[int'(request.entry.flow_id)] = int'(tick_of(request));
        taken_at[int'(request.entry.flow_id)] = cycle;
        armed_total++;
      end
      if (entry_valid && entry_ready) begin
        int flow;
        flow = int'(entry.flow_id);
        out_total++;
        if (dropped.exists(flow)) begin
          fail($sformatf("entry %0d armed before the clear came out after it", flow));
        end else if (!placed.exists(flow)) begin
          fail($sformatf("entry %0d never armed or out twice", flow));
        end else begin
          if (!fired_at.exists(placed[flow]) || fired_at[placed[flow]] <= taken_at[flow]) begin
            fail($sformatf("entry %0d out before its tick %0d fired", flow, placed[flow]));
          end
          placed.delete(flow);
          taken_at.delete(flow);
        end
      end
      if (stat_lost) lost++;
      if (unreadable) fail("unreadable block");
    end
    if (rst_n && fire) begin
      fires++;
      fired_at[int'(position+1'b1)] = cycle;
    end
  end

  // ---------------------------------------------------------------------------
  // Timer region model
  // ---------------------------------------------------------------------------

  typedef struct {
    longint            due;
    bit                chain;
    logic [WALK_W-1:0] walk;
    logic [LINE_W-1:0] data;
  } response_t;

  logic      [LINE_W-1:0] blocks          [int];
  bit                     block_written   [int];
  response_t              responses       [$];
  int                     line_writes = 0;
  int                     block_reads = 0;

  function automatic logic [LINE_W-1:0] block_line(int block);
    if (blocks.exists(block)) return blocks[block];
    return '0;
  endfunction

  // A line is a whole block of entries armed at one tick and not yet out
  function automatic void check_line(logic [LINE_W-1:0] data);
    int tick;
    tick = -1;
    for (int word = 1; word <= ENTRIES; word++) begin
      hd_timer_entry_t value;
      int              flow;
      value = data[64*word+:64];
      flow  = int'(value.flow_id);
      if (!placed.exists(flow)) begin
        fail($sformatf("line word %0d holds entry %0d, not in the wheel", word, flow));
      end else begin
        if (tick < 0) tick = placed[flow];
        if (placed[flow] != tick) begin
          fail($sformatf("line holds entries of ticks %0d and %0d", tick, placed[flow]));
        end
      end
    end
  endfunction

  // Requests: writes land before the reads of the same edge
  always @(posedge clk) begin
    if (rst_n) begin
      if (line_valid && line_ready) begin
        line_writes++;
        if (!clear) check_line(line_data);
        blocks[int'(line_block)] = line_data;
        block_written[int'(line_block)] = 1'b1;
      end
      if (push_valid && push_ready) begin
        logic [LINE_W-1:0] value;
        value = block_line(int'(push_block));
        value[63:0] = push_link;
        blocks[int'(push_block)] = value;
      end
      if (walk_read_valid && walk_read_ready) begin
        response_t response;
        block_reads++;
        if (!block_written.exists(int'(walk_read_block))) begin
          fail($sformatf(
               "walk read of block %0d, which holds no line written since", walk_read_block));
        end
        block_written.delete(int'(walk_read_block));
        response.due   = cycle + $urandom_range(4, 40);
        response.chain = 1'b0;
        response.walk  = walk_read_walk;
        response.data  = block_line(int'(walk_read_block));
        responses.push_back(response);
      end
      if (chain_read_valid && chain_read_ready) begin
        response_t response;
        response.due   = cycle + $urandom_range(4, 40);
        response.chain = 1'b1;
        response.walk  = '0;
        response.data  = block_line(int'(chain_read_block));
        responses.push_back(response);
      end
    end
  end

  // Responses, one a cycle as on the shared port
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
      walk_rsp_valid  = !response.chain;
      chain_rsp_valid = response.chain;
      walk_rsp_walk   = response.walk;
      walk_rsp_data   = response.data;
      chain_rsp_link  = response.data[63:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------

  task automatic wait_arms();
    while (arms.size() != 0) @(negedge clk);
  endtask

  task automatic wait_fire();
    int fires_seen;
    fires_seen = fires;
    for (int waited = 0; waited < 3 * TICK_CYCLES && fires == fires_seen; waited++) @(negedge clk);
    if (fires == fires_seen) fail("no tick fired");
  endtask

  // Waits until every entry taken is out and the walks are idle
  task automatic wait_out(int limit_cycles);
    for (int waited = 0; waited < limit_cycles; waited++) begin
      if (placed.size() == 0 && walking == '0 && !entry_valid) break;
      @(negedge clk);
    end
    if (placed.size() != 0) fail($sformatf("%0d entries never came out", placed.size()));
  endtask

  // One tick at a time: a tick of k entries writes k / 7 lines and reads back
  // exactly those blocks, and the rest come from its tail
  task automatic run_fire();
    for (int count = 1; count <= 20; count++) begin
      int lines_before;
      int reads_before;
      int distance;
      wait_fire();
      lines_before = line_writes;
      reads_before = block_reads;
      distance = 2 + count % 3;
      for (int index = 0; index < count; index++) void'(arm(position, distance));
      wait_arms();
      wait_out((distance + 3) * TICK_CYCLES);
      if (line_writes - lines_before != count / ENTRIES) begin
        fail($sformatf("tick of %0d entries wrote %0d lines", count, line_writes - lines_before));
      end
      if (block_reads - reads_before != count / ENTRIES) begin
        fail($sformatf("tick of %0d entries read %0d blocks", count, block_reads - reads_before));
      end
    end
    $display("%s: ticks of 1 to 20 entries, %0d line writes, %0d block reads", TEST, line_writes,
             block_reads);
  endtask

  task automatic run_flood();
    real per_entry;
    arm_percent = FLOOD_PERCENT;
    for (int index = 0; index < FLOOD_ENTRIES; index++) begin
      void'(arm(position, TICK_W'($urandom_range(2, FLOOD_SPREAD))));
      while (arms.size() > 4) @(negedge clk);
    end
    wait_arms();
    arm_percent = 100;
    wait_out((FLOOD_SPREAD + 4) * TICK_CYCLES);
    per_entry = real'(line_writes) / real'(armed_total);
    $display(
        "%s: %0d entries in %0d ticks, %0.3f line writes and %0.3f block reads per entry, limit %0.3f",
        TEST, armed_total, fires, per_entry, real'(block_reads) / real'(armed_total),
        1.0 / real'(ENTRIES));
    if (line_writes * ENTRIES > armed_total) fail("more than one line write per seven entries");
    if (block_reads != line_writes) begin
      fail($sformatf("%0d block reads for %0d line writes", block_reads, line_writes));
    end
  endtask

  // Partly filled tails on 300 ticks, and a full block on some, cleared while
  // a fired tick's tail waits for the visits. Entries armed after the clear
  // at the same ticks come out alone.
  task automatic run_clear();
    logic [TICK_W-1:0] base;
    int                waited;
    int                lines_before;
    wait_fire();
    base = position;
    for (int tick = 1; tick <= 300; tick++) begin
      for (int index = 0; index < 1 + tick % 6; index++) void'(arm(base, TICK_W'(tick)));
      if (tick % 50 == 0)
        for (int index = 0; index < ENTRIES; index++) void'(arm(base, TICK_W'(tick)));
    end
    wait_arms();

    // Hold the visits until a fired tail waits in the walks
    force entry_ready = 1'b0;
    for (waited = 0; waited < 3 * TICK_CYCLES && !walking[WALKS]; waited++) @(negedge clk);
    if (!walking[WALKS]) fail("no tail waiting in the walks before the clear");
    clear = 1'b1;
    foreach (placed[flow]) dropped[flow] = 1'b1;
    placed.delete();
    taken_at.delete();
    arms.delete();
    @(negedge clk);
    clear = 1'b0;
    release entry_ready;
    if (walking != '0) fail("walks still busy after the clear");
    while (clear_busy) @(negedge clk);
    wait_fire();

    // Fresh entries at the ticks whose tails held entries
    lines_before = line_writes;
    base = position;
    for (int tick = 2; tick <= 40; tick++) void'(arm(base, TICK_W'(tick)));
    wait_arms();
    wait_out(44 * TICK_CYCLES);
    if (line_writes != lines_before) begin
      fail($sformatf(
           "%0d line writes for ticks of one entry each after the clear", line_writes - lines_before
           ));
    end
    $display("%s: %0d ticks with tails cleared, %0d entries dropped, %0d out", TEST, 300,
             dropped.size(), out_total);
  endtask

  // The tick's six entries are armed early and the seventh is offered from
  // thirteen cycles before the fire to one after, so over the rounds the
  // append that completes the block is in stage B while the detach is taken,
  // in stage A and in stage R. The coverage of each is required.
  int race_take = 0;
  int race_a = 0;
  int race_r = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.spare_pop) begin
      if (u_dut.fire) race_take++;
      if (u_dut.op_a_valid && u_dut.op_a_detach && u_dut.op_a_tick == u_dut.op_b_tick) race_a++;
      if (u_dut.op_r_valid && u_dut.op_r_detach && u_dut.op_r_tick == u_dut.op_b_tick) race_r++;
    end
  end

  task automatic run_race();
    for (int round = 0; round < 60; round++) begin
      int lead;
      int fires_seen;
      lead = 12 - round % 15;
      wait_fire();
      repeat (4) @(negedge clk);
      for (int index = 0; index < ENTRIES - 1; index++) void'(arm(position, 1));
      wait_arms();
      // A tick fires two cycles after the time reaches its fire time
      if (lead >= 0) begin
        while (!u_dut.due && time_ns + NS_PER_CYCLE * (lead - 1) < u_dut.next_fire) begin
          @(negedge clk);
        end
      end else begin
        fires_seen = fires;
        while (fires == fires_seen) @(negedge clk);
        repeat (-lead - 1) @(negedge clk);
      end
      void'(arm(position, 1));
      wait_arms();
      wait_out(4 * TICK_CYCLES);
    end
    $display("%s: block completed with the detach taken %0d, in stage A %0d, in stage R %0d times",
             TEST, race_take, race_a, race_r);
    if (race_take == 0) fail("no block completed in the cycle its tick fired");
    if (race_a == 0) fail("no block completed with its detach in stage A");
    if (race_r == 0) fail("no block completed with its detach in stage R");
  endtask

  initial begin
    void'($urandom(TEST.len() * 131 + 7));
    clear = 1'b0;
    rst_n = 1'b0;
    repeat (6) @(negedge clk);
    rst_n = 1'b1;
    while (clear_busy) @(negedge clk);

    if (TEST == "age_tail_flood") run_flood();
    else if (TEST == "age_tail_clear") run_clear();
    else if (TEST == "age_tail_race") run_race();
    else run_fire();

    wait_out(10 * TICK_CYCLES);
    if (lost != 0) fail($sformatf("%0d entries found no block", lost));
    $display("%s: %0d entries armed, %0d out, %0d line writes, %0d block reads", TEST, armed_total,
             out_total, line_writes, block_reads);
    if (errors == 0) begin
      $display("RESULT: PASS %s", TEST);
    end else begin
      $display("RESULT: FAIL %s %0d errors", TEST, errors);
    end
    $finish;
  end

endmodule

module tb_age_tail_fire;
  tb_age_tail #(.TEST("age_tail_fire")) u_tb ();
endmodule

module tb_age_tail_flood;
  tb_age_tail #(.TEST("age_tail_flood")) u_tb ();
endmodule

module tb_age_tail_clear;
  tb_age_tail #(.TEST("age_tail_clear")) u_tb ();
endmodule

module tb_age_tail_race;
  tb_age_tail #(.TEST("age_tail_race")) u_tb ();
endmodule
