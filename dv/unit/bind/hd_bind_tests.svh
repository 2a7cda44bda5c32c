// =============================================================================
// hd_bind_tests.svh: binder test programs
// =============================================================================

// ---------------------------------------------------------------------------
// Completion order and R8
// ---------------------------------------------------------------------------

task automatic run_order();
  localparam int PER_ENGINE = 40;
  hd_cpl_t      sent                         [ENGINES] [$];
  hd_ctl_done_t expected_ctl                 [      $];
  int           next                         [ENGINES];
  int           handle = 0;
  int           release_index = 0;
  int           total = ENGINES * PER_ENGINE;
  int           waited = 0;

  cpl_pct = 70;
  release_pct = 30;
  for (int engine = 0; engine < ENGINES; engine++) begin
    next[engine] = 0;
    for (int index = 0; index < PER_ENGINE; index++) begin
      hd_cpl_t entry;
      entry = '0;
      entry.engine = ENGINE_W'(engine);
      entry.cell_index = CELL_W'($urandom_range(CELLS - 1));
      case ($urandom_range(
          9
      ))
        0: entry.kind = TASK_EXPIRY;
        1: entry.kind = TASK_EVICT;
        2: entry.kind = TASK_RENUMBER;
        default: entry.kind = TASK_PACKET;
      endcase
      entry.handle = HANDLE_W'(handle++);
      entry.has_frame = (entry.kind == TASK_PACKET) && ($urandom_range(7) != 0);
      entry.verdict = hd_verdict_e'($urandom_range(2));
      entry.flow_active = $urandom_range(1);
      sent[engine].push_back(entry);
      cpl_queue[engine].push_back(entry);
    end
  end

  while (ref_log.size() < total && waited < 40000) begin
    @(posedge clk);
    waited++;
  end
  repeat (10) @(posedge clk);
  if (ref_log.size() != total) begin
    fail($sformatf("%0d references returned of %0d", ref_log.size(), total));
    return;
  end

  // The reference order is the completion order: each engine's own order,
  // each frame's release accepted in an earlier cycle and in the same order
  foreach (ref_log[index]) begin
    int engine;
    hd_cpl_t entry;
    engine = int'(ref_log[index].cell_ref.engine);
    if (engine >= ENGINES || next[engine] >= PER_ENGINE) begin
      fail("reference from an unknown completion");
      continue;
    end
    entry = sent[engine][next[engine]++];
    if (ref_log[index].cell_ref.cell_index != entry.cell_index) begin
      fail($sformatf(
           "engine %0d reference for cell %0d, expected %0d",
           engine,
           ref_log[index].cell_ref.cell_index,
           entry.cell_index
           ));
    end
    if (entry.has_frame) begin
      if (release_index >= release_log.size()) begin
        fail("reference of a frame that was never released");
      end else begin
        if (release_log[release_index].rel.handle != entry.handle ||
            release_log[release_index].rel.verdict != entry.verdict) begin
          fail($sformatf(
               "release %0d is handle %0d, expected %0d",
               release_index,
               release_log[release_index].rel.handle,
               entry.handle
               ));
        end
        if (release_log[release_index].cycle >= ref_log[index].cycle) begin
          fail($sformatf(
               "handle %0d: reference at cycle %0d, release accepted at %0d",
               entry.handle,
               ref_log[index].cycle,
               release_log[release_index].cycle
               ));
        end
        release_index++;
      end
    end
    if (entry.kind != TASK_PACKET) begin
      expected_ctl.push_back('{kind: entry.kind, tag: entry.handle, found: 1'b1,
                             flow_active: entry.flow_active, ret: entry.ret});
    end
  end
  if (release_index != release_log.size()) begin
    fail("more releases than frame completions");
  end
  if (ctl_log.size() != expected_ctl.size()) begin
    fail($sformatf("%0d control outcomes, expected %0d", ctl_log.size(), expected_ctl.size()));
  end else begin
    foreach (ctl_log[index]) begin
      if (ctl_log[index] != expected_ctl[index]) begin
        fail($sformatf("control outcome %0d differs", index));
      end
    end
  end
endtask

// ---------------------------------------------------------------------------
// Write-back scoreboard
// ---------------------------------------------------------------------------

typedef struct {
  int           index;
  int           engine;
  int           cell_number;
  logic [15:0]  gen;
  hd_snapshot_t snap;
  bit           expired;
  bit           ended;
  int           answer;
} issue_t;

issue_t issued[$];
bit cell_ended[ENGINES][CELLS];

// Snapshots that the release jobs leave, by issue index. A test sets
// next_snaps ahead of issue().
hd_snapshot_t more_snaps[int][$];
hd_snapshot_t next_snaps[$];

function automatic logic [HBM_LINE_ADDR_W-1:0] state_line_of(int slot);
  logic [HBM_ADDR_W-1:0] address;
  address = TABLE_BASE + HBM_ADDR_W'(slot) * 128 + 64;
  return address[HBM_ADDR_W-1:6];
endfunction

// A flow table operation that the binder must send, with its record
typedef struct {
  issue_t     item;
  hd_wb_op_e  op;
  hd_record_t record;
} table_op_t;

function automatic hd_record_t parked_cleared(hd_record_t record);
  hd_record_t result;
  result = record;
  result.state_line.flags.parked = 1'b0;
  return result;
endfunction

// The operations of an insert decision, in order, and its result. A refused
// insert of a holding TCP flow asks its cell for a release job and goes on
// from the snapshot that the job leaves, without a second insert. That
// snapshot is parked, or released again if it holds segments. A refused TCP
// context without a holder is parked at once. A TCP insert without a place
// ends the flow in an end job, after the removal of its parked entry if it
// was parked.
table_op_t insert_ops [$];
bit        insert_jobs[$];
int        insert_parks;

function automatic void expect_insert(issue_t item, output bit result_valid,
                                      output int result_slot);
  hd_snapshot_t snap = item.snap;
  int answer = item.answer;
  int round = 0;
  result_valid = 1'b0;
  result_slot = 0;
  forever begin
    hd_state_line_t line = snap.record.state_line;
    bit tcp = line.state != FLOW_UDP;
    if (round == 0) insert_ops.push_back('{item, WB_INSERT, parked_cleared(snap.record)});
    if (answer == ANSWER_REFUSED && tcp && line.holder_valid) begin
      insert_jobs.push_back(1'b0);
      if (more_snaps.exists(item.index) && more_snaps[item.index].size() > round) begin
        snap = more_snaps[item.index][round];
      end else begin
        snap.record.state_line.holder_valid = 1'b0;
        snap.record.state_line.holder = '0;
      end
      round++;
      continue;
    end
    if (answer == ANSWER_REFUSED && tcp) begin
      hd_record_t record = parked_cleared(snap.record);
      record.state_line.flags.parked = 1'b1;
      record.state_line.holder_valid = 1'b0;
      record.state_line.holder = '0;
      insert_ops.push_back('{item, WB_HALF_OPEN, record});
      insert_parks++;
    end else if (answer < 0 && tcp) begin
      if (line.flags.parked) begin
        insert_ops.push_back('{item, WB_HALF_OPEN_DEL, parked_cleared(snap.record)});
      end
      insert_jobs.push_back(1'b1);
    end else if (answer >= 0) begin
      result_valid = 1'b1;
      result_slot = answer;
    end
    break;
  end
endfunction

// Compare every log with the model of every issued write-back
task automatic check_writebacks();
  issue_t      by_cell_done  [int][$];
  table_op_t   by_cell_table [int][$];
  issue_t      by_cell_notice[int][$];
  hd_mem_req_t mem_expected  [$];
  bit          by_cell_job   [int][$];
  bit          insert_valid  [int];
  int          insert_slot   [int];
  int          parks = 0;

  foreach (issued[index]) begin
    decision_t decision;
    int key;
    key = issued[index].engine * CELLS + issued[index].cell_number;
    decision = expect_decision(issued[index].snap, issued[index].expired, issued[index].ended);
    by_cell_done[key].push_back(issued[index]);
    if (decision.op == WB_INSERT) begin
      bit result_valid;
      int result_slot;
      insert_ops.delete();
      insert_jobs.delete();
      insert_parks = 0;
      expect_insert(issued[index], result_valid, result_slot);
      foreach (insert_ops[op]) by_cell_table[key].push_back(insert_ops[op]);
      foreach (insert_jobs[job]) by_cell_job[key].push_back(insert_jobs[job]);
      parks += insert_parks;
      insert_valid[issued[index].index] = result_valid;
      insert_slot[issued[index].index] = result_slot;
    end else if (decision.op != WB_NONE && decision.op != WB_STATE_LINE) begin
      by_cell_table[key].push_back('{issued[index], decision.op,
                                     parked_cleared(issued[index].snap.record)});
    end
    if (decision.notice) begin
      by_cell_notice[key].push_back(issued[index]);
    end
    if (decision.op == WB_STATE_LINE) begin
      hd_mem_req_t request;
      // A context on a reused slot writes created into its key line first
      if (issued[index].snap.record.key_line.flags[1]) begin
        request = '0;
        request.write = 1'b1;
        request.line = state_line_of(int'(issued[index].snap.slot)) - 1'b1;
        request.group_last = 1'b1;
        request.strobe = LINE_BYTES'(64'h3FC);
        request.data = issued[index].snap.record.key_line;
        mem_expected.push_back(request);
      end
      request = '0;
      request.write = 1'b1;
      request.line = state_line_of(int'(issued[index].snap.slot));
      request.group_last = 1'b1;
      request.strobe = '1;
      request.data = parked_cleared(issued[index].snap.record).state_line;
      mem_expected.push_back(request);
    end
  end

  // Results
  foreach (done_log[index]) begin
    int key;
    issue_t item;
    decision_t decision;
    logic expect_valid;
    logic [SLOT_W-1:0] expect_slot;
    key = int'(done_log[index].engine) * CELLS + int'(done_log[index].cell_index);
    if (!by_cell_done.exists(key) || by_cell_done[key].size() == 0) begin
      fail($sformatf(
           "result for engine %0d cell %0d without a command",
           done_log[index].engine,
           done_log[index].cell_index
           ));
      continue;
    end
    item = by_cell_done[key].pop_front();
    decision = expect_decision(item.snap, item.expired, item.ended);
    expect_valid = 1'b0;
    expect_slot = '0;
    case (decision.op)
      WB_NONE, WB_STATE_LINE: begin
        expect_valid = item.snap.slot_valid;
        expect_slot  = item.snap.slot;
      end
      WB_INSERT: begin
        expect_valid = insert_valid[item.index];
        expect_slot  = SLOT_W'(insert_slot[item.index]);
      end
      default: ;
    endcase
    if (done_log[index].gen != item.gen || done_log[index].slot_valid != expect_valid ||
        (expect_valid && done_log[index].slot != expect_slot)) begin
      fail($sformatf(
           "cell %0d.%0d %s: result gen %h slot %0d/%0d, expected gen %h slot %0d/%0d",
           item.engine,
           item.cell_number,
           decision.op.name(),
           done_log[index].gen,
           done_log[index].slot_valid,
           done_log[index].slot,
           item.gen,
           expect_valid,
           expect_slot
           ));
    end
  end

  // State-line writes, matched by line
  foreach (mem_log[index]) begin
    int found = -1;
    foreach (mem_expected[candidate]) begin
      if (found < 0 && mem_expected[candidate].line == mem_log[index].line) begin
        found = candidate;
      end
    end
    if (found < 0) begin
      fail($sformatf("state-line write to unexpected line %h", mem_log[index].line));
    end else begin
      foreach (mem_expected[candidate]) begin
        if (mem_log[index].line[0] && mem_expected[candidate].line == mem_log[index].line - 1'b1)
        begin
          fail($sformatf("state-line write to %h ahead of its key line", mem_log[index].line));
        end
      end
      if (mem_log[index].write != 1'b1 || mem_log[index].strobe != mem_expected[found].strobe ||
          mem_log[index].lines_minus_one != '0 ||
          mem_log[index].data != mem_expected[found].data) begin
        fail($sformatf("state-line write to %h has wrong fields", mem_log[index].line));
      end
      mem_expected.delete(found);
    end
  end
  if (mem_expected.size() != 0) begin
    fail($sformatf("%0d state-line writes missing", mem_expected.size()));
  end

  // Flow table operations
  foreach (ftab_log[index]) begin
    int key;
    issue_t item;
    table_op_t expected;
    key = int'(ftab_log[index].engine) * CELLS + int'(ftab_log[index].cell_index);
    if (!by_cell_table.exists(key) || by_cell_table[key].size() == 0) begin
      fail($sformatf("unexpected flow table operation %s", ftab_log[index].op.name()));
      continue;
    end
    expected = by_cell_table[key].pop_front();
    item = expected.item;
    // The flow table keeps bucket2, bucket1 and the fingerprint in the
    // reserved bytes of the key line, from bit 0 up
    if (ftab_log[index].op != expected.op ||
        ftab_log[index].slot_valid != item.snap.slot_valid ||
        (item.snap.slot_valid && ftab_log[index].slot != item.snap.slot) ||
        ftab_log[index].record != expected.record ||
        ftab_log[index].bucket2 != item.snap.record.key_line.hashes.bucket2 ||
        ftab_log[index].bucket1 != item.snap.record.key_line.hashes.bucket1 ||
        ftab_log[index].fp != item.snap.record.key_line.hashes.fp) begin
      fail($sformatf(
           "cell %0d.%0d: flow table operation %s, expected %s",
           item.engine,
           item.cell_number,
           ftab_log[index].op.name(),
           expected.op.name()
           ));
    end
  end

  // Teardown notices
  foreach (teardown_log[index]) begin
    int found = 0;
    foreach (by_cell_notice[key]) begin
      if (!found && by_cell_notice[key].size() > 0 &&
          by_cell_notice[key][0].snap.record == teardown_log[index].record) begin
        issue_t item;
        decision_t decision;
        item = by_cell_notice[key].pop_front();
        decision = expect_decision(item.snap, item.expired, item.ended);
        found = 1;
        if (teardown_log[index].reason != decision.reason ||
            teardown_log[index].slot_valid != item.snap.slot_valid ||
            (item.snap.slot_valid && teardown_log[index].slot != item.snap.slot)) begin
          fail($sformatf(
               "cell %0d.%0d: notice reason %s, expected %s",
               item.engine,
               item.cell_number,
               teardown_log[index].reason.name(),
               decision.reason.name()
               ));
        end
      end
    end
    if (!found) begin
      fail("teardown notice for no closed flow");
    end
  end

  // Jobs, in order for each cell
  begin
    int releases = 0;
    int ends = 0;
    foreach (job_log[index]) begin
      int key;
      key = job_log[index].engine * CELLS + job_log[index].cell_number;
      if (!by_cell_job.exists(key) || by_cell_job[key].size() == 0) begin
        fail($sformatf("unexpected job on cell %0d.%0d", job_log[index].engine,
                       job_log[index].cell_number));
      end else if (by_cell_job[key].pop_front() != job_log[index].job_end) begin
        fail($sformatf("cell %0d.%0d: %s job, expected the other kind", job_log[index].engine,
                       job_log[index].cell_number, job_log[index].job_end ? "end" : "release"));
      end
      if (job_log[index].job_end) ends++;
      else releases++;
    end
    foreach (by_cell_job[key]) begin
      if (by_cell_job[key].size() != 0) fail($sformatf("cell key %0d: jobs missing", key));
    end
    $display("%s: %0d release jobs, %0d end jobs, %0d parks", TEST, releases, ends, parks);
  end

  foreach (by_cell_done[key]) begin
    if (by_cell_done[key].size() != 0) fail($sformatf("cell key %0d: results missing", key));
  end
  foreach (by_cell_table[key]) begin
    if (by_cell_table[key].size() != 0) fail($sformatf("cell key %0d: operations missing", key));
  end
  foreach (by_cell_notice[key]) begin
    if (by_cell_notice[key].size() != 0) fail($sformatf("cell key %0d: notices missing", key));
  end
endtask

// Issue one write-back and remember what the model needs. Unless rejoin is
// set, the write-back ends a new residency, which a context delivery starts.
task automatic issue(int engine, int cell_number, hd_snapshot_t snap, bit expired, int answer,
                     bit rejoin = 1'b0);
  issue_t item;
  hd_wb_cmd_t command;
  if (!rejoin) begin
    dlv_queue.push_back('{engine: ENGINE_W'(engine), cell_index: CELL_W'(cell_number)});
    repeat (3) @(posedge clk);
    cell_ended[engine][cell_number] = 1'b0;
  end
  item.index = issued.size();
  item.engine = engine;
  item.cell_number = cell_number;
  item.gen = 16'($urandom());
  item.snap = snap;
  item.expired = expired;
  item.ended = cell_ended[engine][cell_number];
  item.answer = (answer == -2) ? derived_answer(snap.record) : answer;
  if (expect_decision(snap, expired, item.ended).notice) cell_ended[engine][cell_number] = 1'b1;
  if (answer != -2 && expect_decision(snap, expired, item.ended).op == WB_INSERT) begin
    ftab_answer.push_back(answer);
  end
  more_snaps[item.index] = next_snaps;
  foreach (next_snaps[index]) job_snap[engine][cell_number].push_back(next_snaps[index]);
  next_snaps.delete();
  snap_table[engine][cell_number] = snap;
  issued.push_back(item);
  command = '{engine: ENGINE_W'(engine), cell_index: CELL_W'(cell_number), gen: item.gen};
  cmd_queue.push_back(command);
endtask

// An expiry completion for a cell, waited until its reference returns
task automatic expire(int engine, int cell_number, bit active);
  hd_cpl_t entry;
  int start_count;
  entry = '0;
  entry.engine = ENGINE_W'(engine);
  entry.cell_index = CELL_W'(cell_number);
  entry.kind = TASK_EXPIRY;
  entry.handle = HANDLE_W'(7);
  entry.flow_active = active;
  start_count = ref_log.size();
  cpl_queue[engine].push_back(entry);
  while (ref_log.size() == start_count) @(posedge clk);
endtask

// One directed case: the model's operation must also be the one named here
task automatic directed(string name, int engine, int cell_number, hd_snapshot_t snap, bit expired,
                        int answer, hd_wb_op_e op, hd_end_reason_e reason, bit rejoin = 1'b0);
  decision_t decision;
  int start_count;
  decision = expect_decision(snap, expired, rejoin && cell_ended[engine][cell_number]);
  if (decision.op != op || (decision.notice && decision.reason != reason)) begin
    fail($sformatf("%s: model gives %s", name, decision.op.name()));
  end
  start_count = done_log.size();
  issue(engine, cell_number, snap, expired, answer, rejoin);
  wait_until_count(done_log, start_count + 1, 400);
  repeat (8) @(posedge clk);
endtask

// ---------------------------------------------------------------------------
// Every decision
// ---------------------------------------------------------------------------

task automatic run_writeback();
  hd_snapshot_t snap;

  ftab_delay_max = 6;
  directed("untracked state", 0, 0, make_snapshot(FLOW_UNTRACKED, 0, 0, 0, 0), 0, 0, WB_NONE,
           END_FIN);
  directed("untracked flag", 0, 1, make_snapshot(FLOW_ESTABLISHED, 0, 0, 0, 1), 0, 0, WB_NONE,
           END_FIN);
  directed("untracked by a failed read, with slot", 0, 2, make_snapshot(FLOW_UNTRACKED, 1, 41, 0, 1),
           0, 0, WB_DELETE, END_FIN);
  directed("closed by RST", 1, 2, make_snapshot(FLOW_CLOSED, 1, 1234, 1, 0), 0, 0, WB_DELETE,
           END_RST);
  directed("closed by FIN", 2, 3, make_snapshot(FLOW_CLOSED, 1, 99, 0, 0), 0, 0, WB_DELETE,
           END_FIN);
  directed("late frame after teardown", 2, 3, make_snapshot(FLOW_CLOSED, 0, 0, 0, 0), 0, 0, WB_NONE,
           END_FIN, 1'b1);
  directed("closed in one residency", 2, 3, make_snapshot(FLOW_CLOSED, 0, 0, 0, 0), 0, 0,
           WB_HALF_OPEN_DEL, END_FIN);

  expire(3, 4, 1'b0);
  directed("closed by expiry", 3, 4, make_snapshot(FLOW_CLOSED, 1, 77, 0, 0), 1, 0, WB_DELETE,
           END_EXPIRY);
  directed("expiry mark used once", 3, 4, make_snapshot(FLOW_CLOSED, 1, 78, 0, 0), 0, 0, WB_DELETE,
           END_FIN);
  expire(3, 5, 1'b1);
  directed("expiry found active", 3, 5, make_snapshot(FLOW_CLOSED, 1, 79, 0, 0), 0, 0, WB_DELETE,
           END_FIN);
  expire(4, 6, 1'b0);
  directed("expiry with RST", 4, 6, make_snapshot(FLOW_CLOSED, 1, 80, 1, 0), 1, 0, WB_DELETE,
           END_RST);

  directed("closed half-open", 5, 7, make_snapshot(FLOW_CLOSED, 0, 0, 0, 0), 0, 0, WB_HALF_OPEN_DEL,
           END_FIN);
  directed("closed half-open RST", 5, 8, make_snapshot(FLOW_CLOSED, 0, 0, 1, 0), 0, 0,
           WB_HALF_OPEN_DEL, END_RST);
  directed("new", 6, 9, make_snapshot(FLOW_NEW, 0, 0, 0, 0), 0, 0, WB_HALF_OPEN, END_FIN);
  directed("SYN sent", 7, 10, make_snapshot(FLOW_SYN_SENT, 0, 0, 0, 0), 0, 0, WB_HALF_OPEN,
           END_FIN);
  directed("SYN received", 8, 11, make_snapshot(FLOW_SYN_RCVD, 1, 5, 0, 0), 0, 0, WB_HALF_OPEN,
           END_FIN);
  directed("established with slot", 9, 12, make_snapshot(FLOW_ESTABLISHED, 1, 8388607, 0, 0), 0, 0,
           WB_STATE_LINE, END_FIN);
  directed("FIN wait with slot", 10, 13, make_snapshot(FLOW_FIN_WAIT, 1, 0, 0, 0), 0, 0,
           WB_STATE_LINE, END_FIN);
  directed("closing with slot", 11, 14, make_snapshot(FLOW_CLOSING, 1, 31337, 0, 0), 0, 0,
           WB_STATE_LINE, END_FIN);
  directed("UDP with slot", 12, 15, make_snapshot(FLOW_UDP, 1, 4242, 0, 0), 0, 0, WB_STATE_LINE,
           END_FIN);
  directed("established insert", 13, 0, make_snapshot(FLOW_ESTABLISHED, 0, 0, 0, 0), 0, 777,
           WB_INSERT, END_FIN);
  directed("UDP insert, table full", 19, 15, make_snapshot(FLOW_UDP, 0, 0, 0, 0), 0, -1, WB_INSERT,
           END_FIN);

  // Several in flight at once, on different cells
  begin
    int start_count;
    start_count = done_log.size();
    for (int index = 0; index < 16; index++) begin
      hd_flow_state_e state;
      state = hd_flow_state_e'($urandom_range(8));
      snap  = make_snapshot(state, $urandom_range(1), $urandom_range(100000), $urandom_range(1), 0);
      issue(14 + index % 6, index, snap, 0, -2);
    end
    wait_until_count(done_log, start_count + 16, 2000);
  end

  repeat (20) @(posedge clk);
  check_writebacks();
endtask

// ---------------------------------------------------------------------------
// Throttled paths
// ---------------------------------------------------------------------------

task automatic run_throttle();
  localparam int WRITEBACKS = 400;
  int in_flight[int];
  int issued_count = 0;
  int done_seen = 0;
  int waited = 0;

  mem_pct = 15;
  ftab_pct = 30;
  teardown_pct = 40;
  ftab_delay_max = 12;
  ftab_reorder_pct = 50;

  while ((issued_count < WRITEBACKS || done_seen < done_log.size() || in_flight.size() > 0) &&
         waited < 60000) begin
    // Retire cells whose result came back
    while (done_seen < done_log.size()) begin
      int key;
      key = int'(done_log[done_seen].engine) * CELLS + int'(done_log[done_seen].cell_index);
      in_flight.delete(key);
      done_seen++;
    end
    if (issued_count < WRITEBACKS && cmd_queue.size() < 2) begin
      int engine;
      int cell_number;
      engine = $urandom_range(ENGINES - 1);
      cell_number = $urandom_range(CELLS - 1);
      if (!in_flight.exists(engine * CELLS + cell_number)) begin
        hd_flow_state_e state;
        // Mostly state-line writes, so the write path is loaded
        state = ($urandom_range(3) == 0) ? hd_flow_state_e'($urandom_range(8)) : FLOW_ESTABLISHED;
        in_flight[engine*CELLS+cell_number] = 1;
        issue(engine, cell_number, make_snapshot(
              state,
              $urandom_range(
                  3
              ) != 0,
              issued_count * 16 + $urandom_range(
                  15
              ),
              $urandom_range(
                  3
              ) == 0,
              0
              ), 0, -2);
        issued_count++;
      end
    end
    @(posedge clk);
    waited++;
  end
  if (issued_count != WRITEBACKS || in_flight.size() != 0) begin
    fail($sformatf("%0d issued, %0d still in flight", issued_count, in_flight.size()));
  end
  repeat (40) @(posedge clk);
  check_writebacks();
endtask

// ---------------------------------------------------------------------------
// Read-back completions
// ---------------------------------------------------------------------------

// A read-back completion releases its frame, with its strip bit, in engine
// order, and returns no reference and no control outcome
task automatic run_readback();
  localparam int PER_ENGINE = 40;
  hd_cpl_t sent          [int];
  int      owner         [int];
  int      order         [int];
  int      next_release  [ENGINES];
  int      next_ref      [ENGINES];
  int      next_ctl      [ENGINES];
  hd_cpl_t expected_refs [ENGINES] [$];
  hd_cpl_t expected_ctls [ENGINES] [$];
  int      frames = 0;
  int      refs = 0;
  int      readbacks = 0;
  int      handle = 0;
  int      waited = 0;

  cpl_pct = 70;
  release_pct = 40;
  for (int engine = 0; engine < ENGINES; engine++) begin
    next_release[engine] = 0;
    next_ref[engine] = 0;
    next_ctl[engine] = 0;
    for (int index = 0; index < PER_ENGINE; index++) begin
      hd_cpl_t entry;
      entry = '0;
      entry.engine = ENGINE_W'(engine);
      entry.cell_index = CELL_W'($urandom_range(CELLS - 1));
      entry.handle = HANDLE_W'(handle);
      entry.verdict = hd_verdict_e'($urandom_range(2));
      entry.flow_active = $urandom_range(1);
      entry.strip = $urandom_range(3) == 0;
      if ($urandom_range(2) == 0) begin
        // Read-back frames come from the tasks that take held segments
        case ($urandom_range(
            2
        ))
          0: entry.kind = TASK_EVICT;
          1: entry.kind = TASK_RENUMBER;
          default: entry.kind = TASK_PACKET;
        endcase
        entry.readback = 1'b1;
        entry.has_frame = 1'b1;
        entry.strip = 1'b0;
        readbacks++;
      end else begin
        case ($urandom_range(
            9
        ))
          0: entry.kind = TASK_EXPIRY;
          1: entry.kind = TASK_EVICT;
          default: entry.kind = TASK_PACKET;
        endcase
        entry.has_frame = (entry.kind == TASK_PACKET) && ($urandom_range(7) != 0);
        expected_refs[engine].push_back(entry);
        if (entry.kind != TASK_PACKET) expected_ctls[engine].push_back(entry);
        refs++;
      end
      if (entry.has_frame) frames++;
      sent[handle]  = entry;
      owner[handle] = engine;
      order[handle] = index;
      handle++;
      cpl_queue[engine].push_back(entry);
    end
  end

  while ((ref_log.size() < refs || release_log.size() < frames) && waited < 40000) begin
    @(posedge clk);
    waited++;
  end
  repeat (20) @(posedge clk);
  $display("READBACK %0d completions, %0d read-back, %0d releases, %0d references",
           ENGINES * PER_ENGINE, readbacks, release_log.size(), ref_log.size());

  // Releases: every frame once, in its engine's order, with verdict and strip
  if (release_log.size() != frames) begin
    fail($sformatf("%0d releases, expected %0d", release_log.size(), frames));
  end
  foreach (release_log[index]) begin
    int key;
    int engine;
    key = int'(release_log[index].rel.handle);
    if (!sent.exists(key) || !sent[key].has_frame) begin
      fail($sformatf("release of unknown handle %0d", key));
      continue;
    end
    engine = owner[key];
    if (order[key] < next_release[engine]) begin
      fail($sformatf("handle %0d released out of engine %0d order", key, engine));
    end
    next_release[engine] = order[key] + 1;
    if (release_log[index].rel.verdict != sent[key].verdict ||
        release_log[index].rel.strip != sent[key].strip) begin
      fail($sformatf(
           "release of handle %0d carries verdict %0d strip %0d",
           key,
           release_log[index].rel.verdict,
           release_log[index].rel.strip
           ));
    end
  end

  // References: only the completions that are not read-back, in order
  if (ref_log.size() != refs) begin
    fail($sformatf("%0d references, expected %0d", ref_log.size(), refs));
  end
  foreach (ref_log[index]) begin
    int engine;
    hd_cpl_t entry;
    engine = int'(ref_log[index].cell_ref.engine);
    if (engine >= ENGINES || expected_refs[engine].size() == 0) begin
      fail($sformatf("reference %0d from engine %0d unexpected", index, engine));
      continue;
    end
    entry = expected_refs[engine].pop_front();
    if (ref_log[index].cell_ref.cell_index != entry.cell_index) begin
      fail($sformatf(
           "engine %0d reference for cell %0d, expected %0d",
           engine,
           ref_log[index].cell_ref.cell_index,
           entry.cell_index
           ));
    end
  end

  // Control outcomes: only the control tasks that are not read-back
  foreach (ctl_log[index]) begin
    int key;
    int engine;
    hd_cpl_t entry;
    key = int'(ctl_log[index].tag);
    if (!sent.exists(key) || sent[key].readback) begin
      fail($sformatf("control outcome for handle %0d of a read-back completion", key));
      continue;
    end
    engine = owner[key];
    if (expected_ctls[engine].size() == 0 || expected_ctls[engine][0].handle != HANDLE_W'(key)) begin
      fail($sformatf("control outcome for handle %0d out of order", key));
      continue;
    end
    entry = expected_ctls[engine].pop_front();
    if (ctl_log[index].kind != entry.kind || ctl_log[index].flow_active != entry.flow_active) begin
      fail($sformatf("control outcome for handle %0d differs", key));
    end
  end
  for (int engine = 0; engine < ENGINES; engine++) begin
    if (expected_ctls[engine].size() != 0) begin
      fail($sformatf(
           "engine %0d: %0d control outcomes missing", engine, expected_ctls[engine].size()));
    end
  end
endtask

// ---------------------------------------------------------------------------
// Release of held segments after a refused insert
// ---------------------------------------------------------------------------

// Inserts of holding and non-holding flows, refused in part, while the
// engines take up to 80 cycles for a job, so jobs pile up and keep their
// entries busy
task automatic run_release();
  localparam int WRITEBACKS = 120;
  int start_count;
  job_delay_max = 80;
  ftab_delay_max = 3;
  ftab_reorder_pct = 30;
  start_count = done_log.size();
  for (int index = 0; index < WRITEBACKS; index++) begin
    hd_snapshot_t snap;
    snap = make_snapshot(FLOW_ESTABLISHED, 0, 0, 0, 0);
    snap.record.state_line.holder_valid = (index % 3) != 2;
    // Answers are derived from the flow ID, since they come out of order
    snap.record.key_line.flow_id = 5 * $urandom_range(100000000) + ((index % 4 < 3) ? 0 : 1);
    while (cmd_queue.size() > 1) @(posedge clk);
    issue(index % ENGINES, (index / ENGINES) % CELLS, snap, 0, -2);
    if (index % ENGINES == ENGINES - 1) wait_until_count(done_log, start_count + index + 1, 4000);
  end
  wait_until_count(done_log, start_count + WRITEBACKS, 8000);
  repeat (200) @(posedge clk);
  if (job_log.size() == 0) fail("no release job");
  check_writebacks();
endtask


// ---------------------------------------------------------------------------
// Parked contexts
// ---------------------------------------------------------------------------

// Refused TCP inserts park their context in the half-open table with no
// holder, UDP ones do not, and a parked context that finds no place has its
// entry removed. Records written to HBM never carry the parked bit.
task automatic run_park();
  hd_snapshot_t snap;
  hd_snapshot_t rejoined;
  int start_count;

  ftab_delay_max = 5;
  snap = make_snapshot(FLOW_ESTABLISHED, 0, 0, 0, 0);
  snap.record.state_line.flags.parked = 1'b0;
  snap.record.state_line.holder_valid = 1'b1;
  directed("refused, holding", 0, 0, snap, 0, ANSWER_REFUSED, WB_INSERT, END_FIN);

  // The release job is followed by the park, not by a second insert
  snap = make_snapshot(FLOW_ESTABLISHED, 0, 0, 0, 0);
  snap.record.state_line.flags.parked = 1'b0;
  snap.record.state_line.holder_valid = 1'b1;
  directed("refused, holding, parked after its release", 9, 9, snap, 0, ANSWER_REFUSED, WB_INSERT,
           END_FIN);
  snap = make_snapshot(FLOW_ESTABLISHED, 0, 0, 0, 0);
  snap.record.state_line.flags.parked = 1'b0;
  snap.record.state_line.holder_valid = 1'b0;
  directed("refused, holding nothing", 1, 1, snap, 0, ANSWER_REFUSED, WB_INSERT, END_FIN);
  snap = make_snapshot(FLOW_FIN_WAIT, 0, 0, 0, 0);
  directed("refused in FIN wait", 2, 2, snap, 0, ANSWER_REFUSED, WB_INSERT, END_FIN);
  snap = make_snapshot(FLOW_UDP, 0, 0, 0, 0);
  snap.record.state_line.holder_valid = 1'b1;
  directed("refused UDP", 3, 3, snap, 0, ANSWER_REFUSED, WB_INSERT, END_FIN);

  snap = make_snapshot(FLOW_ESTABLISHED, 0, 0, 0, 0);
  snap.record.state_line.flags.parked = 1'b1;
  directed("parked, inserted", 4, 4, snap, 0, 4321, WB_INSERT, END_FIN);
  // An insert taken for a holding context sends its slot to the store
  snap = make_snapshot(FLOW_ESTABLISHED, 0, 0, 0, 0);
  snap.record.state_line.flags.parked = 1'b0;
  snap.record.state_line.holder_valid = 1'b1;
  snap.record.state_line.holder = HOLDER_W'(77);
  directed("inserted, holding", 12, 12, snap, 0, 4322, WB_INSERT, END_FIN);
  if (notes_due.size() != 0) fail("inserted, holding: no slot note");
  snap = make_snapshot(FLOW_ESTABLISHED, 0, 0, 0, 0);
  snap.record.state_line.flags.parked = 1'b1;
  snap.record.state_line.holder_valid = 1'b1;
  directed("parked, no place", 5, 5, snap, 0, ANSWER_FULL, WB_INSERT, END_FIN);
  snap = make_snapshot(FLOW_ESTABLISHED, 0, 0, 0, 0);
  snap.record.state_line.flags.parked = 1'b1;
  directed("parked, refused again", 6, 6, snap, 0, ANSWER_REFUSED, WB_INSERT, END_FIN);
  snap = make_snapshot(FLOW_ESTABLISHED, 1, 777, 0, 0);
  snap.record.state_line.flags.parked = 1'b1;
  directed("state line of a parked context", 7, 7, snap, 0, 0, WB_STATE_LINE, END_FIN);
  snap = make_snapshot(FLOW_SYN_RCVD, 0, 0, 0, 0);
  snap.record.state_line.flags.parked = 1'b1;
  directed("handshake write-back", 8, 8, snap, 0, 0, WB_HALF_OPEN, END_FIN);
  snap = make_snapshot(FLOW_ESTABLISHED, 0, 0, 0, 0);
  snap.record.state_line.flags.parked = 1'b0;
  snap.record.state_line.holder_valid = 1'b1;
  directed("no place, holding", 10, 10, snap, 0, ANSWER_FULL, WB_INSERT, END_FIN);
  snap = make_snapshot(FLOW_FIN_WAIT, 0, 0, 0, 0);
  snap.record.state_line.flags.parked = 1'b0;
  directed("no place in FIN wait", 11, 11, snap, 0, ANSWER_FULL, WB_INSERT, END_FIN);

  // A frame rejoins the cell while its release job waits and is held
  // again, so a second release job comes before the park, with no insert
  // between
  snap = make_snapshot(FLOW_ESTABLISHED, 0, 0, 0, 0);
  snap.record.state_line.flags.parked = 1'b0;
  snap.record.state_line.holder_valid = 1'b1;
  rejoined = snap;
  rejoined.record.state_line.dir0.next_seq = snap.record.state_line.dir0.next_seq + 32'd1460;
  rejoined.record.state_line.holder = snap.record.state_line.holder + 1'b1;
  next_snaps.push_back(rejoined);
  rejoined.record.state_line.holder_valid = 1'b0;
  rejoined.record.state_line.holder = '0;
  next_snaps.push_back(rejoined);
  directed("refused, holding, a frame rejoins", 12, 12, snap, 0, ANSWER_REFUSED, WB_INSERT,
           END_FIN, 1'b1);

  // Many in flight, answered out of order, with refusals and no place
  ftab_reorder_pct = 40;
  start_count = done_log.size();
  for (int index = 0; index < 64; index++) begin
    snap = make_snapshot(($urandom_range(3) == 0) ? FLOW_UDP : FLOW_ESTABLISHED, 0, 0, 0, 0);
    snap.record.key_line.flow_id = $urandom_range(1000000);
    while (cmd_queue.size() > 1) @(posedge clk);
    issue(index % ENGINES, (index / ENGINES) % CELLS, snap, 0, -2);
    if (index % ENGINES == ENGINES - 1) wait_until_count(done_log, start_count + index + 1, 4000);
  end
  wait_until_count(done_log, start_count + 64, 8000);
  repeat (100) @(posedge clk);
  check_writebacks();
endtask
