// =============================================================================
// hd_bind_env.sv: binder testbench, neighbours and scoreboard
// =============================================================================

// The environment plays the engines, egress, the context manager, the flow
// table, hd_mem and hd_age around hd_bind. Expected values come from the
// write-back rules of the interface specification. TEST selects the program.
module hd_bind_env #(
    parameter string       TEST = "bind_order",
    parameter int unsigned SEED = 1
);
  import hd_pkg::*;

  localparam longint WATCHDOG_CYCLES = 200000;
  localparam logic [HBM_ADDR_W-1:0] TABLE_BASE = 40'h12_3456_7800;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------

  logic    clk = 1'b0;
  logic    rst_n;
  hd_cfg_t cfg;
  longint  cycle = 0;
  logic    stat_completion;
  logic    stat_state_write;
  logic    stat_teardown;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("RESULT: FAIL %s watchdog", TEST);
      $finish;
    end
  end

  hd_cpl_if cpl_bus[ENGINES] ();
  hd_release_if release_bus ();
  hd_ref_if ref_bus ();
  hd_ctl_done_if ctl_bus ();
  hd_wb_cmd_if cmd_bus ();
  hd_snap_if snap_bus[ENGINES] ();
  hd_mem_if mem_bus ();
  hd_ftab_wb_if ftab_bus ();
  hd_teardown_if teardown_bus ();
  hd_wb_done_if done_bus ();
  hd_ctx_dlv_if dlv_bus ();

  // Slot notes to the segment store, taken on 60% of cycles. Every insert
  // answered with a slot whose record names a holder expects one note.
  logic                 note_valid;
  logic                 note_ready = 1'b0;
  logic [ HOLDER_W-1:0] note_holder;
  logic [FLOW_ID_W-1:0] note_flow_id;
  logic [   SLOT_W-1:0] note_slot;
  logic [HOLDER_W+FLOW_ID_W+SLOT_W-1:0] notes_due[$];

  hd_bind u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .cpl             (cpl_bus),
      .release_out     (release_bus),
      .ref_out         (ref_bus),
      .ctl_done        (ctl_bus),
      .wb_cmd          (cmd_bus),
      .snap            (snap_bus),
      .mem             (mem_bus),
      .ftab_wb         (ftab_bus),
      .teardown        (teardown_bus),
      .wb_done         (done_bus),
      .ctx_dlv         (dlv_bus),
      .note_valid      (note_valid),
      .note_ready      (note_ready),
      .note_holder     (note_holder),
      .note_flow_id    (note_flow_id),
      .note_slot       (note_slot),
      .stat_completion (stat_completion),
      .stat_state_write(stat_state_write),
      .stat_teardown   (stat_teardown)
  );

  // ---------------------------------------------------------------------------
  // Knobs and logs
  // ---------------------------------------------------------------------------

  int cpl_pct = 100;
  int release_pct = 100;
  int mem_pct = 100;
  int ftab_pct = 100;
  int teardown_pct = 100;
  // Longest wait of an engine before it completes a job
  int job_delay_max = 30;
  int ftab_delay_max = 4;
  // Answer a random waiting operation instead of the oldest
  int ftab_reorder_pct = 0;
  int errors = 0;

  typedef struct {
    longint      cycle;
    hd_release_t rel;
  } release_log_t;

  typedef struct {
    longint       cycle;
    hd_cell_ref_t cell_ref;
  } ref_log_t;

  hd_cpl_t      cpl_queue   [ENGINES] [    $];
  release_log_t release_log [      $];
  ref_log_t     ref_log     [      $];
  hd_ctl_done_t ctl_log     [      $];
  hd_mem_req_t  mem_log     [      $];
  hd_ftab_wb_t  ftab_log    [      $];
  hd_teardown_t teardown_log[      $];
  hd_wb_done_t  done_log    [      $];

  // Jobs of the write-back, as the engines take them. A release job leaves
  // the cell's next snapshot without a holder, or takes the one a test
  // queued for the cell, as a frame that rejoined it would leave it.
  typedef struct {
    int engine;
    int cell_number;
    bit job_end;
  } job_log_t;
  job_log_t     job_log     [      $];
  hd_snapshot_t job_snap    [ENGINES] [CELLS] [$];
  hd_snapshot_t snap_table  [ENGINES] [CELLS];
  // Answer of the next inserts: slot, -1 for no place or -3 for a refusal
  localparam int ANSWER_FULL = -1;
  localparam int ANSWER_REFUSED = -3;
  int           ftab_answer [      $];

  task automatic fail(string message);
    errors++;
    $display("ERROR %s: %s (cycle %0d)", TEST, message, cycle);
  endtask

  // ---------------------------------------------------------------------------
  // Engines: completions and snapshots
  // ---------------------------------------------------------------------------

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    logic    valid;
    hd_cpl_t data;
    logic    snap_stage;
    logic [CELL_W-1:0] snap_cell;

    assign cpl_bus[engine].valid = valid;
    assign cpl_bus[engine].cpl = data;
    assign snap_bus[engine].req_ready = 1'b1;

    always @(posedge clk) begin
      if (!rst_n) begin
        valid <= 1'b0;
      end else begin
        if (valid && cpl_bus[engine].ready) begin
          valid <= 1'b0;
        end
        if ((!valid || cpl_bus[engine].ready) && cpl_queue[engine].size() > 0 && $urandom_range(
                99
            ) < cpl_pct) begin
          data  <= cpl_queue[engine].pop_front();
          valid <= 1'b1;
        end
      end
    end

    // A job completes as a RELEASE task of the cell, with no frame
    always @(posedge clk) begin
      if (rst_n && snap_bus[engine].job_valid) begin
        automatic int cell_number = int'(snap_bus[engine].job_cell);
        automatic bit job_end = snap_bus[engine].job_end;
        job_log.push_back('{engine, cell_number, job_end});
        fork
          begin
            hd_cpl_t entry;
            repeat ($urandom_range(job_delay_max)) @(posedge clk);
            if (!job_end) begin
              if (job_snap[engine][cell_number].size() > 0) begin
                snap_table[engine][cell_number] = job_snap[engine][cell_number].pop_front();
              end else begin
                snap_table[engine][cell_number].record.state_line.holder_valid = 1'b0;
                snap_table[engine][cell_number].record.state_line.holder = '0;
              end
            end
            entry = '0;
            entry.engine = ENGINE_W'(engine);
            entry.cell_index = CELL_W'(cell_number);
            entry.kind = TASK_RELEASE;
            entry.handle = HANDLE_W'(job_end);
            entry.flow_active = 1'b1;
            cpl_queue[engine].push_back(entry);
          end
        join_none
      end
    end

    // Fixed two-cycle snapshot, as the engines answer
    always @(posedge clk) begin
      if (!rst_n) begin
        snap_stage <= 1'b0;
        snap_bus[engine].rsp_valid <= 1'b0;
      end else begin
        snap_stage <= snap_bus[engine].req_valid;
        snap_cell <= snap_bus[engine].req_cell;
        snap_bus[engine].rsp_valid <= snap_stage;
        snap_bus[engine].rsp <= snap_table[engine][snap_cell];
        if (snap_bus[engine].req_valid && snap_bus[engine].req_engine != ENGINE_W'(engine)) begin
          fail("snapshot request names another engine");
        end
      end
    end
  end

  // Insert answer when no test gave one: every fifth flow ID finds the table
  // full, and every seventh of the others is refused
  function automatic int derived_answer(hd_record_t record);
    if (record.key_line.flow_id % 5 == 0) begin
      return ANSWER_FULL;
    end
    if (record.key_line.flow_id % 7 == 0) begin
      return ANSWER_REFUSED;
    end
    return int'(record.key_line.flow_id[15:0]);
  endfunction

  // ---------------------------------------------------------------------------
  // Egress, manager, hd_mem, flow table and hd_age
  // ---------------------------------------------------------------------------

  int ftab_wait = 0;
  hd_ftab_wb_t ftab_pending[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      release_bus.ready  <= 1'b0;
      mem_bus.req_ready  <= 1'b0;
      ftab_bus.req_ready <= 1'b0;
      ftab_bus.rsp_valid <= 1'b0;
      teardown_bus.ready <= 1'b0;
      mem_bus.rsp_valid  <= 1'b0;
    end else begin
      if (release_bus.valid && release_bus.ready) begin
        release_log.push_back('{cycle, release_bus.rel});
      end
      if (ref_bus.valid) begin
        ref_log.push_back('{cycle, ref_bus.ref_cell});
      end
      if (ctl_bus.valid) begin
        ctl_log.push_back(ctl_bus.done);
      end
      if (mem_bus.req_valid && mem_bus.req_ready) begin
        mem_log.push_back(mem_bus.req);
      end
      if (ftab_bus.req_valid && ftab_bus.req_ready) begin
        ftab_log.push_back(ftab_bus.req);
        ftab_pending.push_back(ftab_bus.req);
      end
      if (teardown_bus.valid && teardown_bus.ready) begin
        teardown_log.push_back(teardown_bus.notice);
      end
      if (done_bus.valid) begin
        done_log.push_back(done_bus.done);
      end

      release_bus.ready  <= $urandom_range(99) < release_pct;
      mem_bus.req_ready  <= $urandom_range(99) < mem_pct;
      ftab_bus.req_ready <= $urandom_range(99) < ftab_pct;
      teardown_bus.ready <= $urandom_range(99) < teardown_pct;

      // Flow table answers after a random delay, in order unless told otherwise
      ftab_bus.rsp_valid <= 1'b0;
      if (ftab_pending.size() > 0) begin
        if (ftab_wait == 0) begin
          hd_ftab_wb_t op;
          hd_ftab_wb_rsp_t rsp;
          int answer;
          int pick;
          pick = ($urandom_range(99) < ftab_reorder_pct) ? $urandom_range(ftab_pending.size() - 1) :
              0;
          op = ftab_pending[pick];
          ftab_pending.delete(pick);
          answer = derived_answer(op.record);
          if (op.op == WB_INSERT && ftab_answer.size() > 0) begin
            answer = ftab_answer.pop_front();
          end
          rsp = '0;
          rsp.engine = op.engine;
          rsp.cell_index = op.cell_index;
          rsp.id = op.id;
          if (op.op == WB_INSERT) begin
            rsp.table_full = answer < 0;
            rsp.refused = answer == ANSWER_REFUSED;
            rsp.slot_valid = answer >= 0;
            rsp.slot = (answer >= 0) ? SLOT_W'(answer) : '0;
            if (answer >= 0 && op.record.state_line.holder_valid) begin
              notes_due.push_back({op.record.state_line.holder, op.record.key_line.flow_id,
                                   SLOT_W'(answer)});
            end
          end
          ftab_bus.rsp_valid <= 1'b1;
          ftab_bus.rsp <= rsp;
          ftab_wait = $urandom_range(ftab_delay_max);
        end else begin
          ftab_wait--;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && note_valid && note_ready) begin
      automatic int found = -1;
      foreach (notes_due[n]) if (found < 0 && notes_due[n] == {note_holder, note_flow_id, note_slot})
        found = n;
      if (found < 0) fail($sformatf("slot note for holder %0d, flow %08x, slot %0d without an insert",
                                    note_holder, note_flow_id, note_slot));
      else notes_due.delete(found);
    end
    note_ready <= ($urandom_range(99) < 60);
  end

  // ---------------------------------------------------------------------------
  // Manager side: write-back commands
  // ---------------------------------------------------------------------------

  hd_wb_cmd_t cmd_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_bus.valid <= 1'b0;
    end else begin
      if (cmd_bus.valid && cmd_bus.ready) begin
        cmd_bus.valid <= 1'b0;
      end
      if ((!cmd_bus.valid || cmd_bus.ready) && cmd_queue.size() > 0) begin
        cmd_bus.cmd   <= cmd_queue.pop_front();
        cmd_bus.valid <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flow table side: context deliveries
  // ---------------------------------------------------------------------------

  hd_cell_ref_t dlv_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      dlv_bus.valid <= 1'b0;
    end else begin
      hd_ctx_dlv_t delivery;
      delivery = '0;
      dlv_bus.valid <= dlv_queue.size() > 0;
      if (dlv_queue.size() > 0) begin
        hd_cell_ref_t cell_ref;
        cell_ref = dlv_queue.pop_front();
        delivery.engine = cell_ref.engine;
        delivery.cell_index = cell_ref.cell_index;
      end
      dlv_bus.dlv <= delivery;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model of the write-back decision
  // ---------------------------------------------------------------------------

  typedef struct {
    hd_wb_op_e      op;
    logic           notice;
    hd_end_reason_e reason;
  } decision_t;

  // ended: the cell's teardown was decided earlier in the same residency
  function automatic decision_t expect_decision(hd_snapshot_t snap, bit expired, bit ended);
    decision_t result;
    hd_state_line_t line;
    line = snap.record.state_line;
    result.notice = 1'b0;
    result.reason = END_FIN;
    if (line.state == FLOW_UNTRACKED || line.flags.untracked) begin
      result.op = snap.slot_valid ? WB_DELETE : WB_NONE;
    end else if (line.state == FLOW_CLOSED && ended) begin
      result.op = WB_NONE;
    end else if (line.state == FLOW_CLOSED) begin
      result.op = snap.slot_valid ? WB_DELETE : WB_HALF_OPEN_DEL;
      result.notice = 1'b1;
      if (line.dir0.flags.rst_seen || line.dir1.flags.rst_seen) begin
        result.reason = END_RST;
      end else if (expired) begin
        result.reason = END_EXPIRY;
      end
    end else if (line.state == FLOW_NEW || line.state == FLOW_SYN_SENT ||
                 line.state == FLOW_SYN_RCVD) begin
      result.op = WB_HALF_OPEN;
    end else if (snap.slot_valid) begin
      result.op = WB_STATE_LINE;
    end else begin
      result.op = WB_INSERT;
    end
    return result;
  endfunction

  function automatic hd_snapshot_t make_snapshot(hd_flow_state_e state, bit slot_valid, int slot,
                                                 bit rst_seen, bit untracked);
    hd_snapshot_t snap;
    snap = '0;
    for (int word = 0; word < $bits(hd_record_t) / 32; word++) begin
      snap.record[32*word+:32] = $urandom();
    end
    snap.slot_valid = slot_valid;
    snap.slot = SLOT_W'(slot);
    snap.holding = 1'b0;
    snap.record.state_line.state = state;
    snap.record.state_line.flags.untracked = untracked;
    snap.record.state_line.dir0.flags.rst_seen = 1'b0;
    snap.record.state_line.dir1.flags.rst_seen = rst_seen;
    return snap;
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  task automatic reset_dut();
    rst_n = 1'b0;
    cfg = '0;
    cfg.table_base = TABLE_BASE;
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_until_count(ref hd_wb_done_t log[$], input int count, input int limit);
    int waited = 0;
    while (log.size() < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (log.size() < count) begin
      fail($sformatf("waited for %0d results, saw %0d", count, log.size()));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Programs
  // ---------------------------------------------------------------------------

  `include "dv/unit/bind/hd_bind_tests.svh"

  initial begin
    void'($urandom(SEED));
    reset_dut();
    case (TEST)
      "bind_order": run_order();
      "bind_writeback": run_writeback();
      "bind_throttle": run_throttle();
      "bind_readback": run_readback();
      "bind_release": run_release();
      "bind_park": run_park();
      default: fail("unknown test");
    endcase
    repeat (20) @(posedge clk);
    if (notes_due.size() > 0) fail($sformatf("%0d slot notes never sent", notes_due.size()));
    if (errors == 0) begin
      $display("RESULT: PASS %s", TEST);
    end else begin
      $display("RESULT: FAIL %s %0d errors", TEST, errors);
    end
    $finish;
  end

endmodule
