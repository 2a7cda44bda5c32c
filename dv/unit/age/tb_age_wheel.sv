// =============================================================================
// tb_age_wheel.sv: timer wheel, expiry and sweep against a flow model
// =============================================================================

// The testbench plays the flow table, the engines, the retained store and the
// memory. It keeps each flow's record in a line model of HBM, sends the slot
// notices of inserts, moves and deletes, runs expiry, renumber and retained
// span tasks by the rule of the specification and checks every task, flow-end
// record, span release and load floor against its own flow model.
module tb_age_wheel #(
    parameter string TEST = "age_wheel"
);
  import hd_pkg::*;

  localparam int NS_PER_CYCLE = 10;
  localparam int TICK = 2000;
  localparam int SLOTS_USED = 2048;
  localparam int FLOWS_MAX = TEST == "age_close_burst" ? 4096 : 2048;
  localparam longint WATCHDOG_CYCLES = 4_000_000;
  // Time from a tick's fire to its expiry task: list walk, record read and
  // the decision pipeline, with the memory model's latency. Span tasks hold
  // their visits until the store takes each release, and the store's port
  // here is ready only 60% of the time, so the walk of a crowded tick takes
  // longer in age_retain.
  localparam longint VISIT_SLACK = TEST == "age_retain" ? 5000 : 3000;
  // In age_tick_burst 1,500 entries come due in one tick. Each visit costs a
  // record read, a task and a flow-end record on ports that this testbench
  // readies in 70% to 80% of cycles, and the visits are allowed three cycles
  // each, so they end within the next 23 ticks. A flow moved meanwhile waits
  // behind them.
  localparam int BURST_FLOWS = 1500;
  localparam longint BURST_SLACK = BURST_FLOWS * 3 * NS_PER_CYCLE;
  // A task may still find a flow that a packet touched this recently
  localparam longint ACTIVE_WINDOW = 2000;
  localparam logic [HBM_ADDR_W-1:0] TABLE_BASE = 40'h00_4000_0000;
  localparam logic [HBM_ADDR_W-1:0] TIMER_BASE = 40'h80_0000_0000;

  logic                 clk = 1'b0;
  logic                 rst_n;
  logic    [TIME_W-1:0] time_ns;
  hd_cfg_t              cfg;
  logic    [LOAD_W-1:0] load_number;
  logic    [LOAD_W-1:0] load_floor;
  logic                 clear_start;
  logic                 clear_busy;
  logic                 stat_flow_end;
  logic                 stat_entry_lost;
  logic                 stat_expiry_task;
  logic                 stat_renumber_task;
  longint               cycle = 0;
  int                   errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("RESULT: FAIL %s watchdog", TEST);
      $finish;
    end
  end

  initial time_ns = 64'd1_000_000;
  always @(posedge clk) time_ns <= time_ns + NS_PER_CYCLE;

  hd_teardown_if teardown ();
  hd_event_if event_bus ();
  hd_slot_note_if slot_note ();
  hd_slot_task_if slot_task ();
  hd_ctl_done_if done_ftab ();
  hd_ctl_done_if done_bind ();
  hd_mem_if mem ();
  hd_ret_age_if ret_age ();
  logic [RET_TICK_W-1:0] ret_tick;

  hd_age u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_ns           (time_ns),
      .cfg               (cfg),
      .load_number       (load_number),
      .clear_start       (clear_start),
      .clear_busy        (clear_busy),
      .teardown          (teardown),
      .event_out         (event_bus),
      .slot_note         (slot_note),
      .slot_task         (slot_task),
      .ctl_done_ftab     (done_ftab),
      .ctl_done_bind     (done_bind),
      .mem               (mem),
      .ret_age           (ret_age),
      .load_floor        (load_floor),
      .ret_tick          (ret_tick),
      .stat_flow_end     (stat_flow_end),
      .stat_entry_lost   (stat_entry_lost),
      .stat_expiry_task  (stat_expiry_task),
      .stat_renumber_task(stat_renumber_task)
  );

  function automatic void fail(string message);
    errors++;
    if (errors < 30) $display("ERROR %s: %s (cycle %0d, time %0d)", TEST, message, cycle, time_ns);
  endfunction

  // ---------------------------------------------------------------------------
  // HBM line model
  // ---------------------------------------------------------------------------

  logic [LINE_W-1:0] lines[longint];

  function automatic logic [LINE_W-1:0] line_read(longint address);
    if (lines.exists(address)) return lines[address];
    return '0;
  endfunction

  function automatic void line_write(longint address, logic [LINE_W-1:0] data,
                                     logic [LINE_BYTES-1:0] strobe);
    logic [LINE_W-1:0] value;
    value = line_read(address);
    for (int index = 0; index < LINE_BYTES; index++) begin
      if (strobe[index]) value[8*index+:8] = data[8*index+:8];
    end
    lines[address] = value;
  endfunction

  function automatic longint key_address(int slot);
    return longint'(TABLE_BASE >> 6) + 2 * slot;
  endfunction

  typedef struct {
    longint      due;
    hd_mem_rsp_t rsp;
  } pending_rsp_t;

  pending_rsp_t responses          [$];
  bit           mem_hold = 1'b0;
  bit           race_moves = 1'b0;
  int           races = 0;
  int           timer_writes = 0;
  // Port requests by kind while port_window is set
  bit           port_window = 1'b0;
  int           port_lines = 0;
  int           port_fields = 0;
  int           port_records = 0;
  int           port_blocks = 0;
  // With lose_block set, the next timer read picks a line that answers
  // its next four reads with an error
  bit           lose_block = 1'b0;
  longint       lost_line = -1;
  int           lost_reads = 0;

  // Reads take their data when accepted; lines of one read stay in order
  always @(posedge clk) begin
    if (!rst_n) begin
      mem.req_ready <= 1'b0;
      mem.rsp_valid <= 1'b0;
      responses.delete();
    end else begin
      mem.req_ready <= ($urandom_range(99) < 80) && !mem_hold;
      if (mem.req_valid && mem.req_ready && port_window) begin
        if (mem.req.write && longint'(mem.req.line) >= longint'(TIMER_BASE >> 6)) port_lines++;
        else if (mem.req.write) port_fields++;
        else if (mem.req.lines_minus_one == 2'd1) port_records++;
        else port_blocks++;
      end
      if (mem.req_valid && mem.req_ready) begin
        if (mem.req.write) begin
          line_write(longint'(mem.req.line), mem.req.data, mem.req.strobe);
          if (longint'(mem.req.line) < longint'(TIMER_BASE >> 6)) timer_writes++;
        end else begin
          longint due;
          bit     read_error;
          due = cycle + $urandom_range(4, 40);
          if (lose_block && lost_line < 0 && longint'(mem.req.line) >= longint'(TIMER_BASE >> 6)) begin
            lost_line  = longint'(mem.req.line);
            lost_reads = 4;
          end
          read_error = lost_reads > 0 && longint'(mem.req.line) == lost_line;
          if (read_error) lost_reads--;
          for (int index = 0; index <= int'(mem.req.lines_minus_one); index++) begin
            pending_rsp_t entry;
            entry.due       = due + index;
            entry.rsp       = '0;
            entry.rsp.tag   = mem.req.tag;
            entry.rsp.index = 2'(index);
            entry.rsp.last  = index == int'(mem.req.lines_minus_one);
            entry.rsp.data  = line_read(longint'(mem.req.line) + index);
            entry.rsp.error = read_error;
            responses.push_back(entry);
          end
          // The slot changes after the read took its data
          if (race_moves && mem.req.lines_minus_one == 2'd1) begin
            race_visit(int'((longint'(mem.req.line) - longint'(TABLE_BASE >> 6)) / 2));
          end
        end
      end
      if (mem.rsp_valid && mem.rsp_ready) mem.rsp_valid <= 1'b0;
      if (!mem.rsp_valid || mem.rsp_ready) begin
        // Oldest due response of a tag goes first; tags overtake each other
        for (int index = 0; index < responses.size(); index++) begin
          if (responses[index].due <= cycle) begin
            mem.rsp       <= responses[index].rsp;
            mem.rsp_valid <= 1'b1;
            responses.delete(index);
            break;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flow model
  // ---------------------------------------------------------------------------

  typedef enum int {
    FLOW_IDLE_END,
    FLOW_ACTIVE_THEN_IDLE,
    FLOW_FIN_END,
    FLOW_HALF_CLOSE
  } plan_e;

  typedef struct {
    bit             live;
    bit             ended;
    int             slot;
    logic [31:0]    flow_id;
    hd_key_t        key;
    hd_flow_state_e state;
    longint         created;
    longint         last_time;
    longint         touched;
    longint         active_until;
    longint         next_packet;
    int             moves_left;
    longint         next_move;
    plan_e          plan;
    longint         end_at;
    int             packets0;
    int             packets1;
    longint         bytes0;
    longint         bytes1;
    byte            flags0;
    byte            flags1;
    logic [7:0]     load;
    longint         expiry_task_at;
    longint         moved_at;
    longint         fin_due;
    longint         noted_due;
    logic [8:0]     stamp;
    bit             burst;
    int             flow_ends;
    // Retained spans by direction: the span, its acknowledgement tick, the
    // position it was last stamped at, and whether its ack point keeps moving
    bit             span_live[2];
    hd_ret_span_t   span[2];
    logic [7:0]     ack_tick[2];
    longint         ack_moves_until[2];
    int             releases[2];
    longint         span_changed;
  } flow_t;

  flow_t  flows             [ FLOWS_MAX];
  int     flow_count = 0;
  int     slot_owner        [SLOTS_USED];
  longint slot_changed      [SLOTS_USED];
  int     ended_count = 0;
  int     expired_count = 0;
  int     moved_count = 0;
  int     stale_tasks = 0;
  int     rearmed_count = 0;

  function automatic longint timeout_ns(hd_flow_state_e state);
    case (state)
      FLOW_ESTABLISHED:            return longint'(cfg.timeout_established) * 1024;
      FLOW_FIN_WAIT, FLOW_CLOSING: return longint'(cfg.timeout_closing) * 1024;
      FLOW_UDP:                    return longint'(cfg.timeout_udp) * 1024;
      default:                     return longint'(cfg.timeout_closed) * 1024;
    endcase
  endfunction

  // The state line keeps bits [49:10] of the last time, which the visit reads
  // back as the latest time with those bits
  function automatic longint deadline_of(int flow);
    return (flows[flow].last_time | 64'h3FF) + timeout_ns(flows[flow].state);
  endfunction

  // A flow is visited at the first tick after its deadline, after its last
  // move (its new entry waits one tick) and after the wheel started
  longint wheel_start = 0;

  // The horizon in force, bounded by the retained spans' age
  function automatic int horizon_ticks();
    int horizon;
    horizon = (cfg.wheel_horizon == 0) ? 1 : int'(cfg.wheel_horizon);
    if (cfg.retain_age != 0 && 16 * int'(cfg.retain_age) - 15 < horizon) begin
      horizon = 16 * int'(cfg.retain_age) - 15;
    end
    return horizon;
  endfunction

  // A FIN shortens the timeout without a visit, so such a flow is due at the
  // later of its deadline and the visit its entry was placed for: the old
  // deadline, or the horizon after the FIN.
  function automatic longint due_of(int flow);
    longint due;
    due = deadline_of(flow);
    if (flows[flow].fin_due > due) due = flows[flow].fin_due;
    if (flows[flow].noted_due > due) due = flows[flow].noted_due;
    if (flows[flow].moved_at + TICK > due) due = flows[flow].moved_at + TICK;
    if (wheel_start + TICK > due) due = wheel_start + TICK;
    return due;
  endfunction

  function automatic hd_record_t record_of(int flow);
    hd_record_t record;
    record                                = '0;
    record.key_line.flags[KEY_LINE_VALID] = 1'b1;
    record.key_line.key                   = flows[flow].key;
    record.key_line.flow_id               = flows[flow].flow_id;
    record.key_line.created               = flows[flow].created;
    record.state_line.state               = flows[flow].state;
    record.state_line.last_time           = line_stamp(flows[flow].last_time);
    record.state_line.load_number         = flows[flow].load;
    record.state_line.dir0.packets        = flows[flow].packets0;
    record.state_line.dir1.packets        = flows[flow].packets1;
    record.state_line.dir0                = with_bytes(record.state_line.dir0, flows[flow].bytes0);
    record.state_line.dir1                = with_bytes(record.state_line.dir1, flows[flow].bytes1);
    record.state_line.dir0.tcp_flags      = flows[flow].flags0;
    record.state_line.dir1.tcp_flags      = flows[flow].flags1;
    if (flows[flow].span_live[0]) begin
      record.state_line.dir0.retainer     = flows[flow].span[0].retainer;
      record.state_line.dir0.scan_page    = flows[flow].span[0].scan_page;
      record.state_line.dir0.ack_distance = flows[flow].span[0].ack_distance;
      record.state_line.dir0.ack_tick     = flows[flow].ack_tick[0];
    end
    if (flows[flow].span_live[1]) begin
      record.state_line.dir1.retainer     = flows[flow].span[1].retainer;
      record.state_line.dir1.scan_page    = flows[flow].span[1].scan_page;
      record.state_line.dir1.ack_distance = flows[flow].span[1].ack_distance;
      record.state_line.dir1.ack_tick     = flows[flow].ack_tick[1];
    end
    return record;
  endfunction

  // A direction's byte count is the stream offset of its scan point. With an
  // ISN of all ones the offset is the scan point itself.
  function automatic hd_dir_state_t with_bytes(hd_dir_state_t dir, longint bytes);
    dir.flags.isn_valid = 1'b1;
    dir.isn             = '1;
    dir.next_seq        = bytes[31:0];
    dir.wrap            = WRAP_W'(bytes >> 32);
    return dir;
  endfunction

  // The flow table writes the whole key line, with the wheel's current stamp
  // in the timer field, and its notice carries that stamp
  function automatic void write_record(int flow);
    hd_record_t record;
    flows[flow].stamp           = slot_note.stamp;
    record                      = record_of(flow);
    record.key_line.timer_valid = 1'b1;
    record.key_line.timer_tick  = 12'(flows[flow].stamp);
    line_write(key_address(flows[flow].slot), record.key_line, '1);
    line_write(key_address(flows[flow].slot) + 1, record.state_line, '1);
  endfunction

  function automatic void write_state(int flow);
    hd_record_t record;
    record = record_of(flow);
    line_write(key_address(flows[flow].slot) + 1, record.state_line, '1);
  endfunction

  function automatic void clear_slot(int slot);
    line_write(key_address(slot), '0, 64'h8000_0000_0000_0000);
  endfunction

  // Notices wait in a queue and go out one per handshake
  hd_slot_note_t notes     [$];
  int            note_flows[$];

  function automatic void note_push(hd_slot_note_e kind, int flow, int old_slot);
    hd_slot_note_t note;
    note.kind     = kind;
    note.flow_id  = flows[flow].flow_id;
    note.slot     = SLOT_W'(flows[flow].slot);
    note.old_slot = SLOT_W'(old_slot);
    note.stamp    = flows[flow].stamp;
    note.state    = flows[flow].state;
    notes.push_back(note);
    note_flows.push_back(flow);
  endfunction

  int free_slots[$];

  function automatic int take_slot(int want = -1);
    int index;
    index = $urandom_range(free_slots.size() - 1);
    foreach (free_slots[position]) if (free_slots[position] == want) index = position;
    take_slot = free_slots[index];
    free_slots.delete(index);
  endfunction

  function automatic void new_flow(plan_e plan, hd_flow_state_e state, int want_slot = -1);
    int flow;
    flow = flow_count++;
    flows[flow].live = 1'b1;
    flows[flow].ended = 1'b0;
    flows[flow].active_until = 0;
    flows[flow].next_packet = 0;
    flows[flow].end_at = 0;
    flows[flow].packets1 = 0;
    flows[flow].bytes1 = 0;
    flows[flow].flags1 = 0;
    flows[flow].flow_ends = 0;
    flows[flow].moved_at = 0;
    flows[flow].fin_due = 0;
    flows[flow].noted_due = 0;
    flows[flow].burst = 1'b0;
    for (int dir = 0; dir < 2; dir++) begin
      flows[flow].span_live[dir] = 1'b0;
      flows[flow].span[dir] = '0;
      flows[flow].ack_tick[dir] = '0;
      flows[flow].ack_moves_until[dir] = 0;
      flows[flow].releases[dir] = 0;
    end
    flows[flow].span_changed = 0;
    flows[flow].plan = plan;
    flows[flow].state = state;
    flows[flow].slot = take_slot(want_slot);
    flows[flow].flow_id = $urandom();
    // A few flows share their flow ID with an earlier one
    if (flow > 4 && $urandom_range(19) == 0) flows[flow].flow_id = flows[flow-3].flow_id;
    for (int word = 0; word < $bits(hd_key_t) / 8; word++)
    flows[flow].key[8*word+:8] = 8'($urandom());
    flows[flow].created = time_ns;
    flows[flow].last_time = time_ns;
    flows[flow].touched = time_ns;
    flows[flow].load = load_number;
    flows[flow].packets0 = 1;
    flows[flow].bytes0 = $urandom_range(1500);
    flows[flow].flags0 = 8'($urandom());
    flows[flow].expiry_task_at = -1;
    if (plan == FLOW_ACTIVE_THEN_IDLE) begin
      flows[flow].active_until = time_ns + 3 * timeout_ns(state) + $urandom_range(20 * TICK);
      flows[flow].next_packet  = time_ns + $urandom_range(timeout_ns(state) / 2);
    end
    if (plan == FLOW_FIN_END || plan == FLOW_HALF_CLOSE) begin
      flows[flow].end_at = time_ns + $urandom_range(timeout_ns(state) * 3 / 4);
    end
    flows[flow].moves_left = ($urandom_range(2) == 0) ? $urandom_range(1, 3) : 0;
    flows[flow].next_move = time_ns + $urandom_range(timeout_ns(state));
    slot_owner[flows[flow].slot] = flow;
    slot_changed[flows[flow].slot] = time_ns;
    write_record(flow);
    note_push(NOTE_INSERT, flow, 0);
  endfunction

  // Flow-end records expected, in the order the notices went out
  hd_teardown_t teardowns    [$];
  int           teardown_flow[$];
  int           record_flow  [$];

  function automatic void end_flow(int flow, hd_end_reason_e reason);
    hd_teardown_t notice;
    notice.reason                  = reason;
    notice.slot_valid              = 1'b1;
    notice.slot                    = SLOT_W'(flows[flow].slot);
    notice.record                  = record_of(flow);
    flows[flow].live               = 1'b0;
    flows[flow].ended              = 1'b1;
    flows[flow].span_live[0]       = 1'b0;
    flows[flow].span_live[1]       = 1'b0;
    slot_owner[flows[flow].slot]   = -1;
    slot_changed[flows[flow].slot] = time_ns;
    clear_slot(flows[flow].slot);
    note_push(NOTE_REMOVE, flow, 0);
    free_slots.push_back(flows[flow].slot);
    teardowns.push_back(notice);
    teardown_flow.push_back(flow);
    ended_count++;
  endfunction

  function automatic void move_flow(int flow);
    int old_slot;
    old_slot = flows[flow].slot;
    flows[flow].slot = take_slot();
    slot_owner[flows[flow].slot] = flow;
    slot_owner[old_slot] = -1;
    slot_changed[flows[flow].slot] = time_ns;
    slot_changed[old_slot] = time_ns;
    write_record(flow);
    clear_slot(old_slot);
    free_slots.push_back(old_slot);
    note_push(NOTE_MOVE, flow, old_slot);
    flows[flow].moved_at = time_ns;
    moved_count++;
  endfunction

  function automatic void packet(int flow);
    flows[flow].last_time = time_ns;
    flows[flow].touched = time_ns;
    flows[flow].load = load_number;
    if ($urandom_range(1)) begin
      flows[flow].packets1++;
      flows[flow].bytes1 += $urandom_range(1500);
      flows[flow].flags1 |= 8'($urandom());
    end else begin
      flows[flow].packets0++;
      flows[flow].bytes0 += $urandom_range(1500);
      flows[flow].flags0 |= 8'($urandom());
    end
    write_state(flow);
  endfunction

  // A flow moved away, and another inserted in its slot, while its record is
  // being read by a visit
  function automatic void race_visit(int slot);
    int flow;
    if (slot < 0 || slot >= SLOTS_USED || slot_owner[slot] < 0 || $urandom_range(5) != 0) return;
    if (free_slots.size() < 2 || flow_count >= FLOWS_MAX) return;
    flow = slot_owner[slot];
    if (!flows[flow].live || flows[flow].moves_left == 0) return;
    flows[flow].moves_left--;
    move_flow(flow);
    new_flow(FLOW_IDLE_END, FLOW_UDP, slot);
    races++;
  endfunction

  // ---------------------------------------------------------------------------
  // Retained spans
  // ---------------------------------------------------------------------------

  // A span ages once bits [11:4] of the wheel position are RETAIN_AGE past
  // its acknowledgement tick, so it is released between 16 RETAIN_AGE - 15
  // and 16 RETAIN_AGE ticks after its stamp, later only by the visit's own
  // time
  localparam int RELEASE_SLACK_TICKS = 4;

  typedef struct {
    int flow;
    int           slot;
    logic [31:0]  flow_id;
    bit           dir;
    hd_ret_span_t span;
  } release_t;

  bit       retain_on = 1'b0;
  release_t releases_due       [$];
  int       released_count = 0;
  int       age_tasks = 0;
  int       span_count = 0;
  int       moved_acks = 0;
  int       emptied_spans = 0;

  // With clear_at_release set, the next span task outcome that let go of
  // spans comes in the cycle of a table clear. With clear_at_finish set, the
  // last release of a visit is taken in the cycle before one, so the visit's
  // finish meets the clear.
  bit       clear_at_release = 1'b0;
  bit       clear_at_finish = 1'b0;
  bit       clear_request = 1'b0;
  int       release_clears = 0;
  int       released_flow;
  int       clear_outcomes = 0;
  int       clear_finishes = 0;

  // The outcome or finish met by each clear
  always @(posedge clk) begin
    if (rst_n && clear_start) begin
      if (done_bind.valid && done_bind.done.kind == TASK_RET_AGE &&
          done_bind.done.ret.released != '0) begin
        clear_outcomes++;
      end
      if (u_dut.u_release.finish_valid) clear_finishes++;
    end
  end

  function automatic void request_clear();
    clear_request = 1'b1;
    release_clears++;
    forget_flows();
  endfunction

  function automatic bit releases_left(int flow);
    foreach (releases_due[index]) if (releases_due[index].flow == flow) return 1'b1;
    return 1'b0;
  endfunction

  always @(negedge clk) begin
    if (clear_request) begin
      clear_request = 1'b0;
      clear_start   = 1'b1;
      @(negedge clk);
      clear_start = 1'b0;
    end
  end

  function automatic logic [11:0] wheel_position();
    return u_dut.position;
  endfunction

  function automatic int span_age_ticks(int flow, int dir);
    return int'(12'(wheel_position() - {flows[flow].ack_tick[dir], 4'd0}));
  endfunction

  function automatic bit span_aged(int flow, int dir);
    return flows[flow].span_live[dir] &&
        8'(wheel_position()[11:4] - flows[flow].ack_tick[dir]) >= cfg.retain_age;
  endfunction

  function automatic void span_stamp(int flow, int dir);
    flows[flow].ack_tick[dir] = wheel_position() [11:4];
    flows[flow].span_changed  = time_ns;
  endfunction

  function automatic void new_span(int flow, int dir, longint moves_for);
    flows[flow].span_live[dir] = 1'b1;
    flows[flow].span[dir].retainer = 20'($urandom_range(1, (1 << 20) - 1));
    flows[flow].span[dir].scan_page = 20'($urandom_range(1, (1 << 20) - 1));
    flows[flow].span[dir].scan_point = $urandom();
    flows[flow].span[dir].ack_distance = 20'($urandom_range(1, 255 * 4096));
    flows[flow].ack_moves_until[dir] = time_ns + moves_for;
    span_stamp(flow, dir);
    span_count++;
  endfunction

  // The engine's control task: each aged span goes to the store
  function automatic hd_ret_done_t let_go(int flow);
    hd_ret_done_t ret;
    ret = '0;
    for (int dir = 0; dir < 2; dir++) begin
      if (span_aged(flow, dir)) begin
        release_t entry;
        ret.released[dir] = 1'b1;
        ret.span[dir] = flows[flow].span[dir];
        entry = '{flow, flows[flow].slot, flows[flow].flow_id, 1'(dir), flows[flow].span[dir]};
        releases_due.push_back(entry);
        flows[flow].span_live[dir] = 1'b0;
        flows[flow].span_changed   = time_ns;
        flows[flow].releases[dir]++;
        if (flows[flow].releases[dir] > 1)
          fail($sformatf("flow %0d dir %0d released twice", flow, dir));
      end
    end
    write_state(flow);
    return ret;
  endfunction

  // Spans whose ack point still moves are stamped again, a few are emptied
  // by an acknowledgement, and every other one must go before its age plus
  // the slack
  function automatic void step_spans(int flow);
    for (int dir = 0; dir < 2; dir++) begin
      if (!flows[flow].span_live[dir]) continue;
      if (time_ns < flows[flow].ack_moves_until[dir] && $urandom_range(15) == 0) begin
        span_stamp(flow, dir);
        flows[flow].span[dir].ack_distance = 20'($urandom_range(1, 255 * 4096));
        packet(flow);
        moved_acks++;
      end else if (time_ns < flows[flow].ack_moves_until[dir] && $urandom_range(199) == 0) begin
        flows[flow].span_live[dir] = 1'b0;
        flows[flow].span_changed   = time_ns;
        packet(flow);
        emptied_spans++;
      end else if (retain_on && span_age_ticks(
              flow, dir
          ) > 16 * int'(cfg.retain_age) + RELEASE_SLACK_TICKS) begin
        fail($sformatf(
             "flow %0d dir %0d span not released %0d ticks after its stamp",
             flow,
             dir,
             span_age_ticks(
                 flow, dir
             )
             ));
        flows[flow].span_live[dir] = 1'b0;
      end
    end
  endfunction

  // The retained store's age port
  always @(posedge clk) begin
    if (!rst_n) begin
      ret_age.ready <= 1'b0;
    end else begin
      ret_age.ready <= $urandom_range(99) < 60;
      if (ret_age.valid && ret_age.ready) begin
        int found;
        found = -1;
        foreach (releases_due[index]) begin
          if (found < 0 && SLOT_W'(releases_due[index].slot) == ret_age.rel.slot &&
              releases_due[index].flow_id == ret_age.rel.flow_id &&
              releases_due[index].dir == ret_age.rel.dir) begin
            found = index;
          end
        end
        if (found < 0) begin
          fail($sformatf(
               "release of slot %0d flow %h dir %0d not let go",
               ret_age.rel.slot,
               ret_age.rel.flow_id,
               ret_age.rel.dir
               ));
        end else begin
          if (ret_age.rel.span != releases_due[found].span) begin
            fail($sformatf(
                 "release of flow %0d dir %0d carries span %h, expected %h",
                 releases_due[found].flow,
                 releases_due[found].dir,
                 ret_age.rel.span,
                 releases_due[found].span
                 ));
          end
          released_flow = releases_due[found].flow;
          releases_due.delete(found);
          released_count++;
          if (clear_at_finish && !releases_left(released_flow)) begin
            clear_at_finish = 1'b0;
            request_clear();
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Notice and teardown drivers
  // ---------------------------------------------------------------------------

  // An insert's entry is placed by its timeout from the end of the 1,024 ns
  // unit in which its notice is taken, and a move's at the tick after that
  int noted_flow;

  function automatic void noted(int flow, hd_slot_note_t note);
    if (note.kind == NOTE_INSERT) begin
      flows[flow].noted_due = (time_ns | 64'h3FF) + timeout_ns(note.state);
    end else if (note.kind == NOTE_MOVE) begin
      flows[flow].moved_at = time_ns;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_note.valid <= 1'b0;
    end else begin
      if (slot_note.valid && slot_note.ready) begin
        slot_note.valid <= 1'b0;
        noted(noted_flow, slot_note.note);
      end
      if ((!slot_note.valid || slot_note.ready) && notes.size() != 0 && $urandom_range(
              3
          ) != 0) begin
        slot_note.note  <= notes.pop_front();
        noted_flow      <= note_flows.pop_front();
        slot_note.valid <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      teardown.valid <= 1'b0;
    end else begin
      if (teardown.valid && teardown.ready) teardown.valid <= 1'b0;
      if ((!teardown.valid || teardown.ready) && teardowns.size() != 0) begin
        teardown.notice <= teardowns.pop_front();
        teardown.valid  <= 1'b1;
        record_flow.push_back(teardown_flow.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flow table and engine model for tasks
  // ---------------------------------------------------------------------------

  typedef struct {
    longint        due;
    hd_slot_task_t req;
  } task_entry_t;

  task_entry_t tasks[$];

  // The task port can be held closed, and the tasks taken after a clear
  // counted
  bit          task_stall = 1'b0;
  bit          task_watch = 1'b0;
  int          cleared_tasks = 0;

  always @(posedge clk) begin
    if (rst_n && task_watch && slot_task.valid && slot_task.ready) begin
      cleared_tasks++;
      fail($sformatf("task for slot %0d flow %h taken after the clear", slot_task.req.slot,
                     slot_task.req.flow_id));
    end
  end

  function automatic int flow_at(int slot, logic [31:0] flow_id);
    hd_key_line_t key_line;
    key_line = line_read(key_address(slot));
    if (!key_line.flags[KEY_LINE_VALID] || key_line.flow_id != flow_id) return -1;
    return slot_owner[slot];
  endfunction

  // Every task is checked when it is accepted
  function automatic void check_task(hd_slot_task_t req);
    int flow;
    longint deadline;
    if (int'(req.slot) >= SLOTS_USED) begin
      fail($sformatf("task for slot %0d outside the table", req.slot));
      return;
    end
    flow = flow_at(int'(req.slot), req.flow_id);
    if (flow < 0) begin
      // Only an entry whose slot changed while it was being visited may ask
      if (time_ns - slot_changed[req.slot] > ACTIVE_WINDOW + 4 * TICK) begin
        fail($sformatf("task for stale entry slot %0d flow %h", req.slot, req.flow_id));
      end
      stale_tasks++;
      return;
    end
    if (req.kind == TASK_EXPIRY) begin
      deadline = deadline_of(flow);
      if (deadline > time_ns && time_ns - flows[flow].touched > ACTIVE_WINDOW) begin
        fail($sformatf(
             "expiry task for flow %0d, %0d ns before its deadline", flow, deadline - time_ns));
      end
      if (deadline <= time_ns && flows[flow].expiry_task_at < 0) begin
        flows[flow].expiry_task_at = time_ns;
      end
      // A frame that arrives while the task is on its way keeps the flow
      if (flows[flow].plan == FLOW_ACTIVE_THEN_IDLE && $urandom_range(2) == 0) begin
        packet(flow);
        flows[flow].expiry_task_at = -1;
      end
    end else if (req.kind == TASK_RET_AGE) begin
      if (!retain_on) fail($sformatf("span task for flow %0d with RETAIN_AGE 0", flow));
      if (!flows[flow].span_live[0] && !flows[flow].span_live[1] &&
          time_ns - flows[flow].span_changed > ACTIVE_WINDOW + 4 * TICK) begin
        fail($sformatf("span task for flow %0d without a span", flow));
      end
      age_tasks++;
    end else if (req.kind == TASK_RENUMBER) begin
      if (flows[flow].load == load_number && time_ns - flows[flow].touched > ACTIVE_WINDOW + 4 * TICK) begin
        fail($sformatf("renumber task for flow %0d with the current load number", flow));
      end
    end else begin
      fail($sformatf("task of kind %0d", req.kind));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_task.ready <= 1'b0;
      done_ftab.valid <= 1'b0;
      done_bind.valid <= 1'b0;
      tasks.delete();
    end else begin
      slot_task.ready <= !task_stall && $urandom_range(99) < 70;
      done_ftab.valid <= 1'b0;
      done_bind.valid <= 1'b0;
      if (slot_task.valid && slot_task.ready) begin
        task_entry_t entry;
        check_task(slot_task.req);
        entry.due = cycle + $urandom_range(3, 60);
        entry.req = slot_task.req;
        tasks.push_back(entry);
      end
      if (tasks.size() != 0 && tasks[0].due <= cycle) begin
        task_entry_t entry;
        int flow;
        entry = tasks.pop_front();
        flow = (int'(entry.req.slot) < SLOTS_USED) ?
            flow_at(int'(entry.req.slot), entry.req.flow_id) : -1;
        if (flow < 0) begin
          done_ftab.valid <= 1'b1;
          done_ftab.done <= '{
              kind: entry.req.kind,
              tag: entry.req.tag,
              found: 1'b0,
              flow_active: 1'b0,
              ret: '0
          };
        end else begin
          bit idle;
          hd_ret_done_t ret;
          idle = entry.req.kind == TASK_EXPIRY && deadline_of(flow) <= time_ns;
          ret  = '0;
          if (entry.req.kind == TASK_RET_AGE) ret = let_go(flow);
          done_bind.valid <= 1'b1;
          done_bind.done <= '{
              kind: entry.req.kind,
              tag: entry.req.tag,
              found: 1'b1,
              flow_active: !idle,
              ret: ret
          };
          if (idle) begin
            expired_count++;
            end_flow(flow, END_EXPIRY);
          end else begin
            // The write-back of the task saves the current load number
            flows[flow].load = load_number;
            write_state(flow);
            if (entry.req.kind == TASK_EXPIRY) rearmed_count++;
          end
          if (clear_at_release && ret.released != '0) begin
            clear_at_release = 1'b0;
            request_clear();
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flow-end records
  // ---------------------------------------------------------------------------

  int     records = 0;
  longint latest_expiry = 0;
  longint latest_moved = 0;
  int     no_block_events = 0;
  int     no_block_entries = 0;
  int     unreadable_events = 0;
  int     unreadable_entries = 0;

  function automatic longint late_limit(int flow);
    return TICK + VISIT_SLACK + 2000 + (flows[flow].burst ? BURST_SLACK : 0);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      event_bus.ready <= 1'b0;
    end else begin
      event_bus.ready <= $urandom_range(99) < 70;
      if (event_bus.valid && event_bus.ready && event_bus.event_rec.hdr.kind == EVENT_ERROR) begin
        if (event_bus.event_rec.hdr.reason == MEMERR_NO_BLOCK) begin
          no_block_events++;
          no_block_entries += event_bus.event_rec.hdr.count;
        end else if (event_bus.event_rec.hdr.reason == MEMERR_TIMER_LOST) begin
          unreadable_events++;
          unreadable_entries += event_bus.event_rec.hdr.count;
        end else begin
          fail($sformatf("error record of reason %0d", event_bus.event_rec.hdr.reason));
        end
      end else if (event_bus.valid && event_bus.ready) begin
        hd_end_body_t body;
        int flow;
        records++;
        body = event_bus.event_rec.body;
        if (record_flow.size() == 0) begin
          fail("flow-end record without a notice");
        end else begin
          flow = record_flow.pop_front();
          flows[flow].flow_ends++;
          if (flows[flow].flow_ends > 1) fail($sformatf("flow %0d ended twice", flow));
          if (event_bus.event_rec.hdr.kind != EVENT_FLOW_END ||
              event_bus.event_rec.hdr.flow_id != flows[flow].flow_id ||
              event_bus.event_rec.hdr.slot != 32'(flows[flow].slot) ||
              body.key != flows[flow].key || body.first_time != flows[flow].created ||
              body.last_time != line_time(
                  line_stamp(flows[flow].last_time), event_bus.event_rec.hdr.time_ns
              ) || body.dir0.packets != 32'(flows[flow].packets0) || body.dir1.packets !=
                  32'(flows[flow].packets1) || body.dir0.bytes != 64'(flows[flow].bytes0) ||
                  body.dir1.bytes != 64'(flows[flow].bytes1) || body.dir0.tcp_flags !=
                  flows[flow].flags0 || body.dir1.tcp_flags != flows[flow].flags1) begin
            fail($sformatf("flow-end record of flow %0d differs", flow));
          end
          // Retries of the lost block hold the tick's other blocks back
          if (event_bus.event_rec.hdr.reason == END_EXPIRY && TEST != "age_timer_error") begin
            longint late;
            late = longint'(event_bus.event_rec.hdr.time_ns) - due_of(flow);
            if (late > latest_expiry) latest_expiry = late;
            if (flows[flow].moved_at != 0 && late > latest_moved) latest_moved = late;
            if (longint'(event_bus.event_rec.hdr.time_ns) < deadline_of(
                    flow
                ) || late > late_limit(
                    flow
                )) begin
              fail($sformatf("expiry record of flow %0d %0d ns after its deadline", flow, late));
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------

  // Flows are stepped every 16 cycles; every live flow past its deadline by
  // more than one tick and the visit time must have had its expiry task
  task automatic step_flows(bit allow_moves);
    for (int flow = 0; flow < flow_count; flow ++) begin
      if (!flows[flow].live) continue;
      step_spans(flow);
      if (flows[flow].plan == FLOW_ACTIVE_THEN_IDLE && time_ns < flows[flow].active_until &&
          time_ns >= flows[flow].next_packet) begin
        packet(flow);
        flows[flow].next_packet = time_ns + $urandom_range(timeout_ns(flows[flow].state) * 9 / 10);
      end
      if (flows[flow].plan == FLOW_FIN_END && time_ns >= flows[flow].end_at) begin
        end_flow(flow, END_FIN);
        continue;
      end
      // A FIN moves the flow to the shorter closing timeout
      if (flows[flow].plan == FLOW_HALF_CLOSE && flows[flow].state == FLOW_ESTABLISHED &&
          time_ns >= flows[flow].end_at) begin
        longint horizon_due;
        horizon_due = time_ns + (longint'(horizon_ticks()) + 1) * TICK;
        flows[flow].fin_due = due_of(flow) + TICK;
        if (horizon_due < flows[flow].fin_due) flows[flow].fin_due = horizon_due;
        flows[flow].state = FLOW_FIN_WAIT;
        packet(flow);
      end
      if (allow_moves && flows[flow].moves_left > 0 && time_ns >= flows[flow].next_move &&
          free_slots.size() > 0) begin
        move_flow(flow);
        flows[flow].moves_left--;
        flows[flow].next_move = time_ns + $urandom_range(timeout_ns(flows[flow].state));
      end
      if (flows[flow].expiry_task_at < 0 && due_of(flow) + late_limit(flow) - 2000 < time_ns) begin
        fail($sformatf(
             "flow %0d (slot %0d) not expired %0d ns after its deadline",
             flow,
             flows[flow].slot,
             time_ns - deadline_of(
                 flow
             )
             ));
        flows[flow].expiry_task_at = time_ns;
      end
    end
  endtask

  function automatic int live_flows();
    live_flows = 0;
    for (int flow = 0; flow < flow_count; flow ++) live_flows += flows[flow].live;
  endfunction

  // Every flow is stopped by a reset or a clear without a record
  function automatic void forget_flows();
    for (int flow = 0; flow < flow_count; flow ++) begin
      if (flows[flow].live) begin
        flows[flow].live = 1'b0;
        clear_slot(flows[flow].slot);
        free_slots.push_back(flows[flow].slot);
        slot_owner[flows[flow].slot]   = -1;
        slot_changed[flows[flow].slot] = time_ns;
      end
    end
    foreach (teardown_flow[index]) flows[teardown_flow[index]].ended = 1'b0;
    releases_due.delete();
    notes.delete();
    note_flows.delete();
    teardowns.delete();
    teardown_flow.delete();
  endfunction

  task automatic run_traffic(int new_flows, int spacing_cycles, bit allow_moves);
    int started = 0;
    while (started < new_flows) begin
      repeat (spacing_cycles) @(posedge clk);
      case ($urandom_range(
          9
      ))
        0, 1, 2: new_flow(FLOW_IDLE_END, $urandom_range(1) ? FLOW_UDP : FLOW_ESTABLISHED);
        3, 4, 5: new_flow(FLOW_ACTIVE_THEN_IDLE, $urandom_range(1) ? FLOW_UDP : FLOW_ESTABLISHED);
        6:       new_flow(FLOW_FIN_END, FLOW_ESTABLISHED);
        7:       new_flow(FLOW_HALF_CLOSE, FLOW_ESTABLISHED);
        8:       new_flow(FLOW_IDLE_END, FLOW_FIN_WAIT);
        default: new_flow(FLOW_IDLE_END, FLOW_CLOSED);
      endcase
      started++;
      step_flows(allow_moves);
    end
  endtask

  task automatic drain(bit allow_moves);
    while (live_flows() != 0 || teardowns.size() != 0 || record_flow.size() != 0) begin
      repeat (16) @(posedge clk);
      step_flows(allow_moves);
    end
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    forget_flows();
    foreach (record_flow[index]) flows[record_flow[index]].ended = 1'b0;
    record_flow.delete();
    rst_n = 1'b1;
    #0.2;
  endtask

  // ---------------------------------------------------------------------------
  // Sweep check
  // ---------------------------------------------------------------------------

  logic [LOAD_W-1:0] floor_seen;
  int                floor_changes = 0;

  always @(posedge clk) begin
    if (rst_n && !clear_start) begin
      if (load_floor != floor_seen) begin
        floor_changes++;
        for (int flow = 0; flow < flow_count; flow ++) begin
          if (flows[flow].live && flows[flow].load != load_floor) begin
            fail(
                $sformatf(
                "floor %0d while flow %0d holds load number %0d", load_floor, flow, flows[flow].load
                ));
          end
        end
      end
    end
    floor_seen <= load_floor;
  end

  // Trace of one slot, for debugging
  int trace_slot = -1;
  initial void'($value$plusargs("trace_slot=%d", trace_slot));
  int trace_tick = -1;
  initial void'($value$plusargs("trace_tick=%d", trace_tick));
  always @(posedge clk) begin
    if (trace_tick >= 0 && u_dut.u_wheel.op_b_valid && int'(u_dut.u_wheel.op_b_tick) == trace_tick)
      $display(
          "%0d B detach %0d append %0d head %0d/%0d tail %0d fwd %0d next %0d/%0d tail %0d lost %0d",
          cycle,
          u_dut.u_wheel.op_b_detach,
          u_dut.u_wheel.op_b_append,
          u_dut.u_wheel.head.current.valid,
          u_dut.u_wheel.head.current.block,
          u_dut.u_wheel.head.tail,
          u_dut.u_wheel.forward_valid && u_dut.u_wheel.forward_near,
          u_dut.u_wheel.head_next.current.valid,
          u_dut.u_wheel.head_next.current.block,
          u_dut.u_wheel.head_next.tail,
          u_dut.u_wheel.lost
      );
    if (trace_tick >= 0 && u_dut.u_wheel.u_walk.line_valid && u_dut.u_wheel.u_walk.line_done)
      $display(
          "%0d walk %0d block %0d",
          cycle,
          u_dut.u_wheel.u_walk.line.walk,
          u_dut.u_wheel.u_walk.line.block
      );
  end
  always @(posedge clk) begin
    if (trace_slot >= 0) begin
      if (u_dut.u_wheel.arm_valid && u_dut.u_wheel.arm_ready && int'(u_dut.u_wheel.arm_entry.slot) == trace_slot)
        $display(
            "%0d arm drop %0d notice %0d base %0d dist %0d pos %0d flow %h tick %0d",
            cycle,
            u_dut.u_wheel.arm_drop,
            u_dut.u_visit.pick_note,
            u_dut.u_wheel.arm_base,
            u_dut.u_wheel.arm_distance,
            u_dut.u_wheel.position,
            u_dut.u_wheel.arm_entry.flow_id,
            u_dut.u_wheel.take_tick
        );
      if (u_dut.u_wheel.entry_valid && u_dut.u_wheel.entry_ready && int'(u_dut.u_wheel.entry.slot) == trace_slot)
        $display(
            "%0d visit stamp %0d flow %h",
            cycle,
            u_dut.u_wheel.entry.spare,
            u_dut.u_wheel.entry.flow_id
        );
      if (slot_note.valid && slot_note.ready && (int'(slot_note.note.slot) == trace_slot || int'(slot_note.note.old_slot) == trace_slot))
        $display("%0d note %0d flow %h", cycle, slot_note.note.kind, slot_note.note.flow_id);
      if (slot_task.valid && slot_task.ready && int'(slot_task.req.slot) == trace_slot)
        $display("%0d task %0d", cycle, slot_task.req.kind);
      if (u_dut.u_visit.reach_out_valid && int'(u_dut.u_visit.visit_entry[u_dut.u_visit.reach_out.visit].slot) == trace_slot)
        $display(
            "%0d decide stale %0d exp %0d ren %0d ticks %0d dist %0d",
            cycle,
            u_dut.u_visit.reach_out.stale,
            u_dut.u_visit.reach_out.expired,
            u_dut.u_visit.reach_out.renumber,
            u_dut.u_visit.reach_ticks,
            u_dut.u_visit.disturbed[u_dut.u_visit.reach_out.visit]
        );
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  int lost = 0;
  always @(posedge clk) if (rst_n && stat_entry_lost) lost++;

  logic clear_busy_seen = 1'b1;
  always @(posedge clk) begin
    clear_busy_seen <= clear_busy;
    if (clear_busy || !rst_n) wheel_start = 64'sd1 << 60;
    else if (clear_busy_seen) wheel_start = time_ns;
  end

  task automatic phase_traffic();
    race_moves = 1'b1;
    run_traffic(400, 40, 1'b1);
    drain(1'b1);
    race_moves = 1'b0;
    if (races == 0) fail("no slot changed during a visit");
  endtask

  // Notice intake with a new flow every third cycle, about the insert rate
  // of minimum-size frames at line rate, and no expiry in the window. In
  // age_notice_rate the closing timeout outlasts the window. In
  // age_visit_burst it is 12, six ticks, which must not bring the
  // ESTABLISHED flows back before their own timeout or the horizon.
  logic   rate_window = 1'b0;
  longint rate_cycles = 0;
  longint rate_taken = 0;
  int     rate_backlog = 0;

  always @(posedge clk) begin
    if (rate_window && (slot_note.valid || notes.size() != 0)) rate_cycles++;
    if (rate_window && slot_note.valid && slot_note.ready) rate_taken++;
    if (rate_window && notes.size() > rate_backlog) rate_backlog = notes.size();
  end

  task automatic phase_rate();
    real rate;
    cfg.timeout_established = 32'd12_000;
    if (TEST == "age_notice_rate") cfg.timeout_closing = 32'd240;
    rate_window = 1'b1;
    port_window = 1'b1;
    for (int started = 0; started < 1500; started++) begin
      repeat (3) @(posedge clk);
      new_flow(FLOW_IDLE_END, FLOW_ESTABLISHED);
      if (started % 16 == 0) step_flows(1'b0);
    end
    while (notes.size() != 0 || slot_note.valid) @(posedge clk);
    rate_window = 1'b0;
    rate = real'(rate_taken) / real'(rate_cycles);
    $display(
        "NOTICES %0d taken in %0d busy cycles, %0.3f per cycle, peak backlog %0d, target 0.350",
        rate_taken, rate_cycles, rate, rate_backlog);
    if (rate < 0.350) fail("slot notices taken below the insert rate of minimum-size frames");

    // The port count runs on for two ticks, over the first visits and their arms
    repeat (2 * TICK / NS_PER_CYCLE) @(posedge clk);
    port_window = 1'b0;
    $display(
        "PORT per new flow: %0.2f line writes, %0.2f field writes, %0.2f record reads, %0.2f block reads",
        real'(port_lines) / 1500.0, real'(port_fields) / 1500.0, real'(port_records) / 1500.0,
        real'(port_blocks) / 1500.0);
    // The flow table writes the stamp with the key line
    if (port_fields != 0) fail($sformatf("%0d timer field writes for 1,500 inserts", port_fields));

    // Tail blocks leave as whole lines of seven entries
    if (TEST == "age_notice_rate") begin
      $display("PORT %0d line writes for 1,500 new flows, limit %0.3f per flow", port_lines,
               1.0 / real'(TIMER_BLOCK_ENTRIES));
      if (port_lines * TIMER_BLOCK_ENTRIES > 1500) begin
        fail("more than one block line write per seven new flows");
      end
    end
    drain(1'b0);
  endtask

  // Reset with records, tasks and notices in flight, then a notice and a
  // teardown in the first cycle after reset
  task automatic phase_reset();
    int first_flow;
    run_traffic(120, 30, 1'b1);
    do_reset(7);
    if (!slot_note.ready) fail("slot notice refused in the first cycle after reset");
    if (!teardown.ready) fail("teardown refused in the first cycle after reset");
    new_flow(FLOW_IDLE_END, FLOW_UDP);
    first_flow = flow_count - 1;
    slot_note.note = notes.pop_front();
    noted_flow = note_flows.pop_front();
    slot_note.valid = 1'b1;
    teardown.notice = '0;
    teardown.notice.reason = END_FIN;
    teardown.valid = 1'b1;
    @(posedge clk);
    #0;
    @(negedge clk);
    slot_note.valid = 1'b0;
    teardown.valid  = 1'b0;
    while (clear_busy) @(negedge clk);
    run_traffic(150, 30, 1'b1);
    drain(1'b1);
    if (flows[first_flow].expiry_task_at < 0) fail("flow noticed in the first cycle never expired");
  endtask

  task automatic phase_clear();
    run_traffic(100, 30, 1'b1);

    // The memory is held so that the clear comes while a block line still
    // waits in the write queue, which the clear empties. New flows every
    // third cycle fill a tail block within a few ticks.
    @(negedge clk);
    mem_hold = 1'b1;
    for (int started = 0; started < 1000 && !u_dut.u_wheel.line_valid; started++) begin
      repeat (3) @(negedge clk);
      if (!u_dut.u_wheel.line_valid) new_flow(FLOW_IDLE_END, FLOW_UDP);
    end
    if (!u_dut.u_wheel.line_valid) fail("no block line queued before the clear");
    forget_flows();
    clear_start = 1'b1;
    @(negedge clk);
    clear_start = 1'b0;
    mem_hold = 1'b0;
    if (!clear_busy) fail("clear not busy");
    while (clear_busy) @(negedge clk);
    run_traffic(100, 30, 1'b1);
    drain(1'b1);
  endtask

  // Flows with spans that age, and a table clear in the cycle of a span
  // task's outcome that let go of spans, then one in the cycle of a visit's
  // finish after its last release. No span from before a clear may be
  // released after it, and after each clear the sweep of a load must end,
  // which it can't while a visit is held.
  task automatic phase_clear_release();
    string met[2] = '{"span outcome", "finish"};
    for (int trigger = 0; trigger < 2; trigger++) begin
      int clears;
      cfg.retain_age = 8'd2;
      cfg.timeout_established = 32'd250;
      retain_on = 1'b1;
      clears = release_clears;
      if (trigger == 0) clear_at_release = 1'b1;
      else clear_at_finish = 1'b1;
      for (int index = 0; index < 400 && release_clears == clears; index++) begin
        int flow;
        repeat (40) @(posedge clk);
        if (release_clears != clears) break;
        new_flow(FLOW_IDLE_END, FLOW_ESTABLISHED);
        flow = flow_count - 1;
        new_span(flow, $urandom_range(1), 0);
        write_state(flow);
        step_flows(1'b0);
      end
      clear_at_release = 1'b0;
      clear_at_finish  = 1'b0;
      if (release_clears == clears) fail($sformatf("no %s to start a clear at", met[trigger]));
      repeat (4) @(negedge clk);
      while (clear_busy) @(negedge clk);
      drain(1'b0);
      retain_on = 1'b0;
      cfg.retain_age = 8'd0;

      // A short tick keeps the sweep's turn of the wheel to about 41,000 cycles
      cfg.tick_ns = 32'd100;
      load_number = load_number + 1'b1;
      for (int waited = 0; waited < 80_000 && load_floor != load_number; waited += 16) begin
        repeat (16) @(posedge clk);
      end
      if (load_floor != load_number) begin
        fail($sformatf("sweep not ended after a clear at a %s", met[trigger]));
      end
      cfg.tick_ns = TICK;
    end
    $display("%s: clears met %0d span outcomes and %0d finishes", TEST, clear_outcomes,
             clear_finishes);
    if (clear_outcomes != 1 || clear_finishes != 1) fail("clears missed their outcome or finish");
  endtask

  // Idle UDP flows expire with the task port closed, so their tasks wait in
  // the visits, and a table clear comes then. The clear drops those visits,
  // so no task may be taken once the port opens, and every visit is free.
  task automatic phase_clear_task();
    int waiting;
    cfg.timeout_udp = 32'd6;
    for (int index = 0; index < 40; index++) begin
      new_flow(FLOW_IDLE_END, FLOW_UDP);
      repeat (20) @(posedge clk);
      step_flows(1'b0);
    end
    @(negedge clk);
    task_stall = 1'b1;
    waiting = 0;
    for (int waited = 0; waited < 20_000 && waiting < 8; waited++) begin
      @(negedge clk);
      waiting = $countones(u_dut.u_visit.task_pending);
    end
    if (waiting < 8) fail($sformatf("%0d visits wait for their tasks at the clear", waiting));
    if (!slot_task.valid) fail("no task on offer at the clear");
    forget_flows();
    clear_start = 1'b1;
    @(negedge clk);
    clear_start = 1'b0;
    task_watch  = 1'b1;
    while (clear_busy) @(negedge clk);
    task_stall = 1'b0;
    repeat (2000) @(negedge clk);
    task_watch = 1'b0;
    if (u_dut.u_visit.busy != '0) begin
      fail($sformatf("%0d visits held after the clear", $countones(u_dut.u_visit.busy)));
    end
    $display("%s: %0d visits waited for their tasks at the clear, %0d tasks taken after it", TEST,
             waiting, cleared_tasks);
    cfg.timeout_udp = 32'd20;
    run_traffic(60, 30, 1'b1);
    drain(1'b1);
  endtask

  // New UDP flows, then a timer block that reads with an error four times.
  // The wheel gives its entries up with one error record of reason 6, and
  // those flows never expire, so the rest are forgotten by a reset.
  task automatic phase_timer_error();
    cfg.timeout_udp = 32'd6;
    for (int index = 0; index < 24; index++) begin
      new_flow(FLOW_IDLE_END, FLOW_UDP);
      repeat (20) @(posedge clk);
    end
    lose_block = 1'b1;
    for (int waited = 0; waited < 200_000 && unreadable_events == 0; waited += 16) begin
      repeat (16) @(posedge clk);
    end
    if (unreadable_events != 1 || unreadable_entries == 0) begin
      fail($sformatf("%0d unreadable block records for %0d entries", unreadable_events,
                     unreadable_entries));
    end
    repeat (2000) @(posedge clk);
    do_reset(7);
    while (clear_busy) @(negedge clk);
  endtask

  // The wheel stopped, then restarted with new UDP flows in the next cycles,
  // before the timeout's tick count for the new period is divided. Their
  // entries must still come due at their timeout.
  task automatic phase_tick_start();
    cfg.tick_ns = 32'd0;
    repeat (200) @(posedge clk);
    cfg.timeout_udp = 32'd6;
    cfg.tick_ns = TICK;
    for (int index = 0; index < 8; index++) begin
      new_flow(FLOW_IDLE_END, FLOW_UDP);
      step_flows(1'b0);
    end
    drain(1'b0);
  endtask

  // Flows with timeouts past the wheel's span, then two loads
  task automatic phase_sweep();
    logic [LOAD_W-1:0] target;
    cfg.timeout_established = 32'd12_000;
    for (int index = 0; index < 150; index++) begin
      new_flow(FLOW_IDLE_END, ($urandom_range(3) == 0) ? FLOW_UDP : FLOW_ESTABLISHED);
      repeat (20) @(posedge clk);
    end
    for (int load = 0; load < 2; load++) begin
      repeat ($urandom_range(200, 3000)) @(posedge clk);
      load_number = load_number + 1'b1;
      target = load_number;
      while (load_floor != target) begin
        repeat (16) @(posedge clk);
        step_flows(1'b0);
      end
    end
    repeat (2) @(posedge clk);
    if (floor_changes != 2) fail($sformatf("%0d floor changes, expected 2", floor_changes));
    drain(1'b0);
  endtask

  // Flows with spans in either direction. Some spans keep moving their ack
  // point for a while and a few are emptied by an acknowledgement. Every other
  // span is released once, by age, well before its flow expires. Then a run
  // with RETAIN_AGE 0 releases nothing.
  task automatic phase_retain();
    int with_spans = 0;
    cfg.retain_age = 8'd2;
    cfg.timeout_established = 32'd250;
    retain_on = 1'b1;
    for (int index = 0; index < 300; index++) begin
      int flow;
      repeat (40) @(posedge clk);
      new_flow(FLOW_IDLE_END, $urandom_range(4) == 0 ? FLOW_UDP : FLOW_ESTABLISHED);
      flow = flow_count - 1;
      if (flows[flow].state == FLOW_ESTABLISHED) begin
        for (int dir = 0; dir < 2; dir++) begin
          case ($urandom_range(
              3
          ))
            0: ;
            1: new_span(flow, dir, 0);
            default: new_span(flow, dir, longint'($urandom_range(80)) * TICK);
          endcase
        end
        if (flows[flow].span_live[0] || flows[flow].span_live[1]) begin
          write_state(flow);
          with_spans++;
        end
      end
      step_flows(1'b1);
    end
    drain(1'b1);
    if (releases_due.size() != 0) begin
      fail($sformatf("%0d spans let go but never released", releases_due.size()));
    end
    if (released_count == 0 || moved_acks == 0 || with_spans < 100) begin
      fail($sformatf(
           "stimulus thin: %0d releases, %0d ack moves, %0d flows with spans",
           released_count,
           moved_acks,
           with_spans
           ));
    end

    // RETAIN_AGE 0: spans stay until their flow ends
    cfg.retain_age = 8'd0;
    retain_on = 1'b0;
    age_tasks = 0;
    for (int index = 0; index < 60; index++) begin
      int flow;
      repeat (40) @(posedge clk);
      new_flow(FLOW_IDLE_END, FLOW_ESTABLISHED);
      flow = flow_count - 1;
      new_span(flow, $urandom_range(1), 0);
      write_state(flow);
      step_flows(1'b1);
    end
    drain(1'b1);
    if (age_tasks != 0) fail($sformatf("%0d span tasks with RETAIN_AGE 0", age_tasks));
  endtask

  // Wheel entries: appended, and taken by visits
  longint appended = 0;
  longint taken = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_wheel.op_b_valid && u_dut.u_wheel.op_b_append && !u_dut.u_wheel.lost)
      appended++;
    if (rst_n && u_dut.u_wheel.entry_valid && u_dut.u_wheel.entry_ready) taken++;
  end

  // Closes at the highest close rate, a connection of four frames opened and
  // closed every 11 cycles (0.09 per cycle against 37M per second at
  // 425 MHz), with both timeouts far past the wheel. A closed flow's entry is
  // stale and must leave the wheel within the horizon, so the entries in the
  // wheel stay below the live flows plus the closes of the last horizon.
  localparam int CLOSE_FLOWS = 3000;
  localparam int CLOSE_SPACING = 11;
  localparam int CLOSE_OPEN = 32;
  localparam int CLOSE_HORIZON = 16;

  task automatic phase_close_burst();
    int     open_flows [$];
    longint close_times[$];
    longint in_wheel;
    longint peak = 0;
    longint bound;
    cfg.timeout_established = 32'd12_000;
    cfg.timeout_closing     = 32'd12_000;
    cfg.wheel_horizon       = 12'(CLOSE_HORIZON);
    for (int started = 0; started < CLOSE_FLOWS; started++) begin
      repeat (CLOSE_SPACING) @(posedge clk);
      new_flow(FLOW_IDLE_END, FLOW_ESTABLISHED);
      open_flows.push_back(flow_count - 1);
      if (open_flows.size() > CLOSE_OPEN) begin
        end_flow(open_flows.pop_front(), END_FIN);
        close_times.push_back(time_ns);
      end
      while (close_times.size() != 0 &&
             close_times[0] < time_ns - longint'(CLOSE_HORIZON + 3) * TICK) begin
        void'(close_times.pop_front());
      end
      in_wheel = appended - taken;
      bound = longint'(open_flows.size() + close_times.size()) + 64 + 16;
      if (in_wheel > peak) peak = in_wheel;
      if (in_wheel > bound) begin
        fail($sformatf("%0d entries in the wheel, bound %0d", in_wheel, bound));
      end
    end
    while (open_flows.size() != 0) begin
      repeat (CLOSE_SPACING) @(posedge clk);
      end_flow(open_flows.pop_front(), END_FIN);
    end
    repeat ((CLOSE_HORIZON + 3) * TICK / NS_PER_CYCLE) @(posedge clk);
    in_wheel = appended - taken;
    $display("%s: %0d closes, peak %0d entries in the wheel, %0d left after one horizon", TEST,
             CLOSE_FLOWS, peak, in_wheel);
    if (in_wheel != 0)
      fail($sformatf("%0d entries left one horizon after the last close", in_wheel));
    drain(1'b0);
  endtask

  // 1,500 UDP flows whose last frames share one time come due in one tick:
  // their notices place them by the horizon, spread over the ticks of the
  // inserts, and their first visits place them all at the tick of their
  // common deadline. That tick holds far more entries than one tick's reads
  // take. While it is read, some of its flows not yet visited are moved, and
  // each is placed at the tick after its move, not in the past.
  task automatic phase_tick_burst();
    longint common_last;
    longint due;
    int     moved = 0;
    cfg.timeout_udp = 32'd120;
    cfg.wheel_horizon = 12'd30;
    common_last = time_ns;
    for (int started = 0; started < BURST_FLOWS; started++) begin
      repeat (3) @(posedge clk);
      new_flow(FLOW_IDLE_END, FLOW_UDP);
      flows[flow_count-1].last_time = common_last;
      flows[flow_count-1].burst = 1'b1;
      write_state(flow_count - 1);
    end
    due = deadline_of(flow_count - 1);
    while (time_ns < due + TICK) @(posedge clk);
    // Moves while the crowded tick is read
    for (int flow = 0; flow < flow_count && moved < 40; flow += 29) begin
      if (flows[flow].live && flows[flow].expiry_task_at < 0 && free_slots.size() != 0) begin
        move_flow(flow);
        moved++;
        repeat (20) @(posedge clk);
      end
    end
    if (moved < 10) fail($sformatf("only %0d flows moved during the burst", moved));
    drain(1'b1);
    $display("%s: %0d moved during the burst, latest %0d ns after the move plus one tick", TEST,
             moved, latest_moved);
  endtask

  initial begin
    void'($urandom(TEST == "age_wheel" ? 57 : (TEST == "age_sweep" ? 58 : 59)));
    for (int slot = 0; slot < SLOTS_USED; slot++) begin
      free_slots.push_back(slot);
      slot_owner[slot]   = -1;
      slot_changed[slot] = 0;
    end
    cfg                     = '0;
    cfg.table_base          = TABLE_BASE;
    cfg.timer_base          = TIMER_BASE;
    cfg.tick_ns             = TICK;
    cfg.timeout_established = 32'd40;
    cfg.timeout_closing     = 32'd12;
    cfg.timeout_closed      = 32'd5;
    cfg.timeout_udp         = 32'd20;
    cfg.wheel_horizon       = 12'd4095;
    load_number             = '0;
    clear_start             = 1'b0;
    slot_note.valid         = 1'b0;
    teardown.valid          = 1'b0;
    slot_task.ready         = 1'b0;
    rst_n                   = 1'b0;
    repeat (6) @(negedge clk);
    rst_n = 1'b1;
    while (clear_busy) @(negedge clk);

    if (TEST == "age_wheel") begin
      phase_traffic();
      phase_reset();
      phase_clear();
      if (moved_count == 0 || rearmed_count == 0 || expired_count == 0 || ended_count == expired_count) begin
        fail($sformatf(
             "stimulus thin: %0d moves, %0d re-arms, %0d expired of %0d ended",
             moved_count,
             rearmed_count,
             expired_count,
             ended_count
             ));
      end
    end else if (TEST == "age_retain") begin
      phase_retain();
    end else if (TEST == "age_notice_rate" || TEST == "age_visit_burst") begin
      phase_rate();
    end else if (TEST == "age_close_burst") begin
      phase_close_burst();
    end else if (TEST == "age_tick_burst") begin
      phase_tick_burst();
    end else if (TEST == "age_timer_error") begin
      phase_timer_error();
    end else if (TEST == "age_clear_release") begin
      phase_clear_release();
    end else if (TEST == "age_clear_task") begin
      phase_clear_task();
    end else if (TEST == "age_tick_start") begin
      phase_tick_start();
    end else begin
      phase_sweep();
    end

    repeat (200) @(posedge clk);
    if (lost != 0) fail($sformatf("%0d wheel entries lost", lost));
    if (no_block_entries != lost) begin
      fail($sformatf("%0d entries found no block, %0d in error records", lost, no_block_entries));
    end
    if (unreadable_events != 0 && TEST != "age_timer_error") begin
      fail($sformatf("%0d unreadable block records", unreadable_events));
    end
    for (int flow = 0; flow < flow_count; flow ++) begin
      if (flows[flow].ended && flows[flow].flow_ends != 1) begin
        fail($sformatf("flow %0d has %0d flow-end records", flow, flows[flow].flow_ends));
      end
    end
    $display(
        "%s: %0d flows, %0d expired, %0d ended, %0d moves, %0d races, %0d re-arms, %0d stale tasks, %0d records",
        TEST, flow_count, expired_count, ended_count, moved_count, races, rearmed_count,
        stale_tasks, records);
    $display("%s: expiry records at most %0d ns after the flow's due time, limit %0d", TEST,
             latest_expiry,
             TICK + VISIT_SLACK + 2000 + (TEST == "age_tick_burst" ? BURST_SLACK : 0));
    if (TEST == "age_retain") begin
      $display("%s: %0d spans, %0d released by age, %0d ack moves, %0d emptied by ack", TEST,
               span_count, released_count, moved_acks, emptied_spans);
    end
    if (errors == 0) begin
      $display("RESULT: PASS %s", TEST);
    end else begin
      $display("RESULT: FAIL %s %0d errors", TEST, errors);
    end
    $finish;
  end

endmodule

module tb_age_sweep;
  tb_age_wheel #(.TEST("age_sweep")) u_tb ();
endmodule

module tb_age_retain;
  tb_age_wheel #(.TEST("age_retain")) u_tb ();
endmodule

module tb_age_notice_rate;
  tb_age_wheel #(.TEST("age_notice_rate")) u_tb ();
endmodule

module tb_age_visit_burst;
  tb_age_wheel #(.TEST("age_visit_burst")) u_tb ();
endmodule

module tb_age_close_burst;
  tb_age_wheel #(.TEST("age_close_burst")) u_tb ();
endmodule

module tb_age_tick_burst;
  tb_age_wheel #(.TEST("age_tick_burst")) u_tb ();
endmodule

module tb_age_timer_error;
  tb_age_wheel #(.TEST("age_timer_error")) u_tb ();
endmodule

module tb_age_clear_release;
  tb_age_wheel #(.TEST("age_clear_release")) u_tb ();
endmodule

module tb_age_clear_task;
  tb_age_wheel #(.TEST("age_clear_task")) u_tb ();
endmodule

module tb_age_tick_start;
  tb_age_wheel #(.TEST("age_tick_start")) u_tb ();
endmodule
