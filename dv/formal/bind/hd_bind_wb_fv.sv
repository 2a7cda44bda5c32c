// =============================================================================
// hd_bind_wb_fv.sv: write-back proof harness
// =============================================================================

// One write-back command, chosen by the solver, is followed from its accept
// to its result. Every engine answers a snapshot two cycles after taking the
// request, as the engines do, and all engines share one free snapshot value,
// since only the answering engine's value is read. A job ends whenever the
// solver chooses, and a release job starts a new round of the command.
// After a release job, an insert decision parks the context, or asks for
// another release job when the snapshot holds segments again.
module hd_bind_wb_fv
  import hd_pkg::*;
#(
    parameter  int ENTRIES = 2,
    localparam int ID_W    = $clog2(ENTRIES)
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic            [HBM_LINE_ADDR_W-1:0] table_line_base,
    input logic                                  cmd_valid,
    input hd_wb_cmd_t                            cmd,
    input logic            [        ENGINES-1:0] snap_req_ready,
    input hd_snapshot_t                          snap_value,
    input logic                                  expire_valid,
    input logic            [       ENGINE_W-1:0] expire_engine,
    input logic            [         CELL_W-1:0] expire_cell,
    input logic                                  dlv_valid,
    input logic            [       ENGINE_W-1:0] dlv_engine,
    input logic            [         CELL_W-1:0] dlv_cell,
    input logic                                  mem_req_ready,
    input logic                                  ftab_req_ready,
    input logic                                  ftab_rsp_valid,
    input hd_ftab_wb_rsp_t                       ftab_rsp,
    input logic                                  teardown_ready,
    input logic                                  note_ready,
    input logic                                  job_done_valid,
    input logic            [           ID_W-1:0] job_done_pick,
    input logic                                  watch_pick
);

  localparam int ENGINE_ROWS = 1 << ENGINE_W;

  logic                         cmd_ready;
  logic         [  ENGINES-1:0] snap_req_valid;
  logic         [ ENGINE_W-1:0] snap_req_engine;
  logic         [   CELL_W-1:0] snap_req_cell;
  logic         [  ENGINES-1:0] snap_rsp_valid;
  hd_snapshot_t [  ENGINES-1:0] snap_rsp;
  logic                         mem_req_valid;
  logic                         ftab_req_valid;
  logic                         done_valid;
  hd_wb_done_t                  done;
  logic         [  ENGINES-1:0] job_valid;
  logic         [   CELL_W-1:0] job_cell;
  logic                         job_end;
  logic         [ ENGINE_W-1:0] job_done_engine;
  logic         [   CELL_W-1:0] job_done_cell;
  // Teardown notices, slot notes and statistics are not proved here
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         note_valid;
  logic         [ HOLDER_W-1:0] note_holder;
  logic         [FLOW_ID_W-1:0] note_flow_id;
  logic         [   SLOT_W-1:0] note_slot;
  hd_mem_req_t                  mem_req;
  logic                         mem_rsp_ready;
  hd_ftab_wb_t                  ftab_req;
  logic                         teardown_valid;
  hd_teardown_t                 teardown_notice;
  logic                         stat_state_write;
  logic                         stat_teardown;
  /* verilator lint_on UNUSEDSIGNAL */

  hd_bind_wb #(
      .ENTRIES(ENTRIES)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .table_line_base (table_line_base),
      .cmd_valid       (cmd_valid),
      .cmd_ready       (cmd_ready),
      .cmd             (cmd),
      .snap_req_valid  (snap_req_valid),
      .snap_req_ready  (snap_req_ready),
      .snap_req_engine (snap_req_engine),
      .snap_req_cell   (snap_req_cell),
      .snap_rsp_valid  (snap_rsp_valid),
      .snap_rsp        (snap_rsp),
      .job_valid       (job_valid),
      .job_cell        (job_cell),
      .job_end         (job_end),
      .job_done_valid  (job_done_valid),
      .job_done_engine (job_done_engine),
      .job_done_cell   (job_done_cell),
      .expire_valid    (expire_valid),
      .expire_engine   (expire_engine),
      .expire_cell     (expire_cell),
      .dlv_valid       (dlv_valid),
      .dlv_engine      (dlv_engine),
      .dlv_cell        (dlv_cell),
      .mem_req_valid   (mem_req_valid),
      .mem_req_ready   (mem_req_ready),
      .mem_req         (mem_req),
      .mem_rsp_ready   (mem_rsp_ready),
      .ftab_req_valid  (ftab_req_valid),
      .ftab_req_ready  (ftab_req_ready),
      .ftab_req        (ftab_req),
      .ftab_rsp_valid  (ftab_rsp_valid),
      .ftab_rsp        (ftab_rsp),
      .teardown_valid  (teardown_valid),
      .teardown_ready  (teardown_ready),
      .teardown_notice (teardown_notice),
      .note_valid      (note_valid),
      .note_ready      (note_ready),
      .note_holder     (note_holder),
      .note_flow_id    (note_flow_id),
      .note_slot       (note_slot),
      .done_valid      (done_valid),
      .done            (done),
      .stat_state_write(stat_state_write),
      .stat_teardown   (stat_teardown)
  );

  // ---------------------------------------------------------------------------
  // Engines and flow table
  // ---------------------------------------------------------------------------
  logic [ENGINES-1:0] snap_taken;
  logic [ENGINES-1:0] snap_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_read      <= '0;
      snap_rsp_valid <= '0;
    end else begin
      snap_read      <= snap_taken;
      snap_rsp_valid <= snap_read;
    end
  end

  assign snap_taken = snap_req_valid & snap_req_ready;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    assign snap_rsp[engine] = snap_value;
  end

  // Table operations sent and not yet answered, with their cells
  logic         [ENTRIES-1:0] table_open;
  hd_cell_ref_t [ENTRIES-1:0] table_cell;
  logic                       table_fire;
  logic         [   ID_W-1:0] table_id;
  logic         [   ID_W-1:0] answer_id;

  assign table_fire = ftab_req_valid && ftab_req_ready;
  assign table_id   = ID_W'(ftab_req.id);
  assign answer_id  = ID_W'(ftab_rsp.id);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_open <= '0;
    end else begin
      for (int id = 0; id < ENTRIES; id++) begin
        if (table_fire && table_id == ID_W'(id)) begin
          table_open[id] <= 1'b1;
        end else if (ftab_rsp_valid && answer_id == ID_W'(id)) begin
          table_open[id] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (table_fire) begin
      table_cell[table_id] <= '{engine: ftab_req.engine, cell_index: ftab_req.cell_index};
    end
  end

  // Jobs taken by an engine and not yet ended, by entry. An entry's cell has
  // one write-back in progress, so the job names it.
  logic [ENTRIES-1:0] job_open;
  logic [ENTRIES-1:0] job_taken;

  for (genvar id = 0; id < ENTRIES; id++) begin : g_job
    assign job_taken[id] = 32'(u_dut.entry[id].engine) < ENGINES
        && job_valid[u_dut.entry[id].engine] && job_cell == u_dut.entry[id].cell_index
        && u_dut.busy[id] && !u_dut.result_sent[id];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open <= '0;
    end else begin
      for (int id = 0; id < ENTRIES; id++) begin
        if (job_taken[id]) begin
          job_open[id] <= 1'b1;
        end else if (job_done_valid && job_done_pick == ID_W'(id)) begin
          job_open[id] <= 1'b0;
        end
      end
    end
  end

  assign job_done_engine = u_dut.entry[job_done_pick].engine;
  assign job_done_cell   = u_dut.entry[job_done_pick].cell_index;

  // ---------------------------------------------------------------------------
  // Interface rules
  // ---------------------------------------------------------------------------
  // The initial value marks the first state of every trace
  /* verilator lint_off PROCASSINIT */
  logic                                        first_cycle = 1'b1;
  /* verilator lint_on PROCASSINIT */

  logic                                        cmd_stalled;
  hd_wb_cmd_t                                  cmd_last;
  logic       [HBM_LINE_ADDR_W-1:0]            base_last;
  logic       [    ENGINE_ROWS-1:0][CELLS-1:0] in_flight;
  logic                                        cmd_take;

  assign cmd_take = cmd_valid && cmd_ready;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    cmd_last    <= cmd;
    base_last   <= table_line_base;
    if (!rst_n) begin
      cmd_stalled <= 1'b0;
      in_flight   <= '0;
    end else begin
      cmd_stalled <= cmd_valid && !cmd_ready;
      if (done_valid) begin
        in_flight[done.engine][done.cell_index] <= 1'b0;
      end
      if (cmd_take) begin
        in_flight[cmd.engine][cmd.cell_index] <= 1'b1;
      end
    end
  end

  m_reset_first :
  assume property (@(posedge clk) !first_cycle || !rst_n);

  m_base_fixed :
  assume property (@(posedge clk) first_cycle || table_line_base == base_last);

  // The table base is 256-byte aligned
  m_base_aligned :
  assume property (@(posedge clk) table_line_base[1:0] == '0);

  m_cmd_held :
  assume property (@(posedge clk) !cmd_stalled || (cmd_valid && cmd == cmd_last));

  m_cmd_engine :
  assume property (@(posedge clk) !cmd_valid || 32'(cmd.engine) < ENGINES);

  // R3: a cell has at most one write-back in progress
  m_cmd_one_per_cell :
  assume property (@(posedge clk) !cmd_valid || !in_flight[cmd.engine][cmd.cell_index]);

  m_job_done_open :
  assume property (@(posedge clk) !job_done_valid || (32'(job_done_pick) < ENTRIES
      && job_open[job_done_pick]));

  m_answer_open :
  assume property (@(posedge clk) !ftab_rsp_valid || (32'(ftab_rsp.id) < ENTRIES
      && table_open[answer_id] && ftab_rsp.engine == table_cell[answer_id].engine
      && ftab_rsp.cell_index == table_cell[answer_id].cell_index));

  // ---------------------------------------------------------------------------
  // Watched command
  // ---------------------------------------------------------------------------
  logic                      watch_armed;
  logic                      watch_left;
  hd_wb_cmd_t                watched;
  logic         [  ID_W-1:0] watch_id;
  logic                      watch_requested;
  logic         [       1:0] snap_due;
  logic                      watch_snapped;
  // The snapshot's holding bit plays no part in the write
  /* verilator lint_off UNUSEDSIGNAL */
  hd_snapshot_t              watch_snap;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      watch_live;
  logic                      watch_snap_now;
  logic                      watch_request_now;
  logic                      watch_mem_now;
  // A snapshot marked by key-line flag 1 writes created into its key line
  // ahead of its state line
  logic                      watch_created_now;
  logic                      watch_line_now;
  logic                      watch_created;
  logic                      watch_table_now;
  logic                      watch_answer_now;
  logic                      watch_done_now;
  logic         [       1:0] watch_writes;
  logic                      watch_written;
  logic                      watch_answered;
  logic                      watch_answer_slot_valid;
  logic         [SLOT_W-1:0] watch_answer_slot;
  logic                      watch_deciding;
  logic                      watch_follow;
  logic                      watch_follow_park;
  logic                      watch_follow_now;
  logic                      watch_tcp;
  logic                      watch_insert_full;
  logic                      watch_job_now;
  logic                      watch_job_now_end;
  logic                      watch_job_send_now;
  logic                      watch_job_done_now;
  logic                      watch_job_due;
  logic                      watch_job_out;
  logic                      watch_job_end;
  logic                      watch_again;
  logic                      watch_refused;
  logic                      watch_after_release;
  logic                      watch_insert_due;
  logic                      watch_parks;
  logic                      watch_holds_again;
  logic                      watch_release_now;
  logic                      watch_release_take_now;
  logic                      watch_release_due;

  assign watch_live = watch_armed && !watch_left;
  assign watch_request_now = watch_live && !watch_requested && snap_taken != '0
      && u_dut.request_id == watch_id;
  assign watch_snap_now = watch_live && snap_due == 2'd1;
  assign watch_mem_now = watch_live && mem_req_valid && mem_req_ready
      && mem_req.tag == TAG_W'(watch_id);
  assign watch_created_now = watch_mem_now && watch_snap.record.key_line.flags[1] &&
      !watch_created;
  assign watch_line_now = watch_mem_now && !watch_created_now;
  assign watch_table_now = watch_live && table_fire && table_id == watch_id;
  assign watch_answer_now = watch_live && ftab_rsp_valid && answer_id == watch_id
      && watch_writes != '0;
  assign watch_done_now = watch_live && done_valid && done.engine == watched.engine
      && done.cell_index == watched.cell_index;

  // An insert refused for a TCP flow is followed by its park, unless the
  // snapshot names a holder, which a release job gives up first. A TCP
  // insert that found no place ends the flow in an end job, after the
  // removal of the entry of a parked context. Only the answer after the last
  // operation counts as the command's answer.
  assign watch_tcp = watch_snap.record.state_line.state != FLOW_UDP;
  assign watch_insert_full = watch_answer_now && !watch_follow
      && u_dut.entry[watch_id].op == WB_INSERT && ftab_rsp.table_full && watch_tcp;
  assign watch_follow_now = watch_insert_full && (ftab_rsp.refused ?
      !watch_snap.record.state_line.holder_valid : watch_snap.record.state_line.flags.parked);
  assign watch_job_now = (watch_insert_full && (ftab_rsp.refused ?
      watch_snap.record.state_line.holder_valid : !watch_snap.record.state_line.flags.parked))
      || (watch_answer_now && watch_follow && !watch_follow_park);
  assign watch_job_now_end = !(watch_insert_full && ftab_rsp.refused);
  assign watch_job_send_now = watch_live && 32'(watched.engine) < ENGINES
      && job_valid[watched.engine] && job_cell == watched.cell_index;
  assign watch_job_done_now = watch_live && job_done_valid && job_done_pick == watch_id;

  // The rounds after a release job park an insert, or release again
  assign watch_insert_due = !(watch_snap.record.state_line.flags.untracked
      || watch_snap.record.state_line.state inside {FLOW_UNTRACKED, FLOW_CLOSED, FLOW_NEW,
      FLOW_SYN_SENT, FLOW_SYN_RCVD}) && !watch_snap.slot_valid;
  assign watch_parks = watch_after_release && watch_insert_due
      && !watch_snap.record.state_line.holder_valid;
  assign watch_holds_again = watch_after_release && watch_insert_due
      && watch_snap.record.state_line.holder_valid;
  assign watch_release_now = watch_deciding && watch_holds_again;
  assign watch_release_take_now = watch_live && u_dut.release_take && u_dut.release_id == watch_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_armed     <= 1'b0;
      watch_left      <= 1'b0;
      watch_requested <= 1'b0;
      snap_due        <= '0;
      watch_snapped   <= 1'b0;
      watch_writes    <= '0;
      watch_written   <= 1'b0;
      watch_created   <= 1'b0;
      watch_answered  <= 1'b0;
      watch_deciding  <= 1'b0;
      watch_follow    <= 1'b0;
      watch_job_due   <= 1'b0;
      watch_job_out   <= 1'b0;
      watch_again     <= 1'b0;
      watch_refused   <= 1'b0;
      watch_after_release <= 1'b0;
      watch_release_due <= 1'b0;
    end else begin
      watch_deciding <= watch_snap_now;
      if (cmd_take && watch_pick && !watch_armed) begin
        watch_armed <= 1'b1;
      end
      if (watch_request_now) begin
        watch_requested <= 1'b1;
        snap_due        <= 2'd2;
      end else if (snap_due != '0) begin
        snap_due <= snap_due - 1'b1;
      end
      if (watch_snap_now) begin
        watch_snapped <= 1'b1;
      end
      watch_writes <= watch_writes + 2'(watch_line_now) + 2'(watch_table_now);
      if (watch_line_now) begin
        watch_written <= 1'b1;
      end
      if (watch_created_now) begin
        watch_created <= 1'b1;
      end
      if (watch_answer_now && !watch_follow_now) begin
        watch_answered <= 1'b1;
      end
      if (watch_follow_now) begin
        watch_follow <= 1'b1;
      end
      if (watch_done_now) begin
        watch_left <= 1'b1;
      end
      if (watch_job_now) begin
        watch_job_due <= 1'b1;
      end
      if (watch_insert_full && ftab_rsp.refused && watch_job_now) begin
        watch_refused <= 1'b1;
      end
      if (watch_release_now) begin
        watch_release_due <= 1'b1;
      end
      if (watch_release_take_now) begin
        watch_release_due <= 1'b0;
        watch_job_due     <= 1'b1;
      end
      if (watch_job_send_now) begin
        watch_job_due <= 1'b0;
        watch_job_out <= 1'b1;
      end
      if (watch_request_now) begin
        watch_again <= 1'b0;
      end

      // The end of a release job starts a new round from a new snapshot
      if (watch_job_done_now) begin
        watch_job_out <= 1'b0;
        if (!watch_job_end) begin
          watch_after_release <= 1'b1;
          watch_again     <= 1'b1;
          watch_requested <= 1'b0;
          watch_snapped   <= 1'b0;
          watch_writes    <= '0;
          watch_written   <= 1'b0;
          watch_created   <= 1'b0;
          watch_answered  <= 1'b0;
          watch_follow    <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_take && watch_pick && !watch_armed) begin
      watched  <= cmd;
      watch_id <= u_dut.free_id;
    end
    if (watch_snap_now) begin
      watch_snap <= snap_value;
    end
    if (watch_answer_now) begin
      watch_answer_slot_valid <= ftab_rsp.slot_valid && !ftab_rsp.table_full;
      watch_answer_slot       <= ftab_rsp.slot;
    end
    if (watch_follow_now) begin
      watch_follow_park <= ftab_rsp.refused;
    end
    if (watch_job_now) begin
      watch_job_end <= watch_job_now_end;
    end
    if (watch_release_take_now) begin
      watch_job_end <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  hd_flow_state_e snap_state;
  logic           snap_untracked;
  logic           snap_half_open;
  logic           line_write_due;

  assign snap_state = watch_snap.record.state_line.state;
  assign snap_untracked = watch_snap.record.state_line.flags.untracked
      || snap_state == FLOW_UNTRACKED;
  assign snap_half_open = snap_state inside {FLOW_NEW, FLOW_SYN_SENT, FLOW_SYN_RCVD};
  assign line_write_due = !snap_untracked && snap_state != FLOW_CLOSED && !snap_half_open
      && watch_snap.slot_valid;

  // Records in HBM never carry the parked bit, and a park carries it with no
  // holder
  hd_record_t sent_record;

  always_comb begin
    sent_record = watch_snap.record;
    sent_record.state_line.flags.parked = 1'b0;
    if ((watch_follow && watch_follow_park) || watch_parks) begin
      sent_record.state_line.flags.parked = 1'b1;
      sent_record.state_line.holder_valid = 1'b0;
      sent_record.state_line.holder = '0;
    end
  end

  // The snapshot is read from the command's own cell
  a_snap_cell :
  assert property (@(posedge clk) !rst_n || !watch_request_now
      || (snap_req_engine == watched.engine && snap_req_cell == watched.cell_index));

  // The context is written once, and once more only after an insert's answer
  // that asks for it, after its snapshot and with its snapshot
  a_write_once :
  assert property (@(posedge clk) !rst_n || watch_writes + 2'(watch_line_now)
      + 2'(watch_table_now) <= 2'd1 + 2'(watch_follow));

  a_write_after_snap :
  assert property (@(posedge clk) !rst_n || !(watch_mem_now || watch_table_now) || watch_snapped);

  a_line_write :
  assert property (@(posedge clk) !rst_n || !watch_mem_now || (line_write_due
      && mem_req.write && (watch_created_now ? (mem_req.strobe == LINE_BYTES'(64'h3FC)
      && mem_req.data == LINE_W'(watch_snap.record.key_line)
      && mem_req.line == table_line_base + HBM_LINE_ADDR_W'({watch_snap.slot, 1'b0}))
      : (mem_req.strobe == '1 && mem_req.data == sent_record.state_line
      && mem_req.line == table_line_base + HBM_LINE_ADDR_W'({watch_snap.slot, 1'b1})))));

  a_table_write :
  assert property (@(posedge clk) !rst_n || !watch_table_now || ((!snap_untracked
      || (watch_snap.slot_valid && ftab_req.op == WB_DELETE)) && !line_write_due && ftab_req.engine == watched.engine
      && ftab_req.cell_index == watched.cell_index && ftab_req.record == sent_record
      && (!watch_follow || ftab_req.op == (watch_follow_park ? WB_HALF_OPEN : WB_HALF_OPEN_DEL))
      && (!watch_parks || ftab_req.op == WB_HALF_OPEN) && !watch_holds_again
      && ftab_req.slot_valid == watch_snap.slot_valid && ftab_req.slot == watch_snap.slot));

  // One result, after the write is accepted, with the slot the write leaves
  a_done_in_flight :
  assert property (@(posedge clk) !rst_n || !done_valid || in_flight[done.engine][done.cell_index]);

  // A job goes to the watched cell only when an answer asks for it, and of
  // the kind the answer asks for
  a_job :
  assert property (@(posedge clk) !rst_n || !watch_job_send_now || (watch_job_due
      && job_end == watch_job_end && (job_valid & (job_valid - 1'b1)) == '0));

  a_done_after_write :
  assert property (@(posedge clk) !rst_n || !watch_done_now || (watch_snapped
      && !watch_job_due && !watch_job_out && !watch_again && !watch_release_due
      && done.gen == watched.gen && (watch_written || watch_answered
      || (watch_writes == '0 && !line_write_due && (snap_untracked
      || snap_state == FLOW_CLOSED)))));

  a_done_slot :
  assert property (@(posedge clk) !rst_n || !watch_done_now || (watch_written
      ? (done.slot_valid == watch_snap.slot_valid && done.slot == watch_snap.slot)
      : !watch_answered || (done.slot_valid == watch_answer_slot_valid
      && (!done.slot_valid || done.slot == watch_answer_slot))));

  // ---------------------------------------------------------------------------
  // Invariants for induction
  // ---------------------------------------------------------------------------
  for (genvar id = 0; id < ENTRIES; id++) begin : g_entry
    logic unsent;

    assign unsent = u_dut.busy[id] && !u_dut.result_sent[id];

    h_unsent_in_flight :
    assert property (@(posedge clk) !rst_n || !unsent
        || in_flight[u_dut.entry[id].engine][u_dut.entry[id].cell_index]);

    h_ready_unsent :
    assert property (@(posedge clk) !rst_n || !u_dut.result_ready[id] || unsent);

    for (genvar other = id + 1; other < ENTRIES; other++) begin : g_other
      h_cells_differ :
      assert property (@(posedge clk) !rst_n || !unsent || !u_dut.busy[other]
          || u_dut.result_sent[other] || u_dut.entry[id].engine != u_dut.entry[other].engine
          || u_dut.entry[id].cell_index != u_dut.entry[other].cell_index);
    end
  end

  // Queues of entry numbers, each two deep at two entries
  if (ENTRIES != 2) begin : g_entries_check
    $error("the queue invariants are written for two entries");
  end

  // Places of the watched entry in a queue
  function automatic logic [1:0] places(logic [1:0] count, logic read_pointer,
                                        logic [1:0][ID_W-1:0] storage, logic [ID_W-1:0] id);
    return 2'(count != '0 && storage[read_pointer] == id)
        + 2'(count == 2'd2 && storage[!read_pointer] == id);
  endfunction

  logic      [1:0] in_waiting;
  logic      [1:0] in_mem_queue;
  logic      [1:0] in_table_queue;
  logic      [1:0] in_follow_queue;
  logic      [1:0] in_again_queue;
  logic            expect_line;
  logic            expect_table;
  logic            expect_result;
  hd_wb_op_e       watch_op;
  logic            watch_staged;
  logic            watch_staged_key;
  logic            watch_staged_line;

  assign in_waiting = places(
      u_dut.u_waiting.count, u_dut.u_waiting.read_pointer, u_dut.u_waiting.storage, watch_id
  );
  assign in_mem_queue = places(
      u_dut.u_mem_queue.count, u_dut.u_mem_queue.read_pointer, u_dut.u_mem_queue.storage, watch_id
  );
  assign in_table_queue = places(
      u_dut.u_table_queue.count,
      u_dut.u_table_queue.read_pointer,
      u_dut.u_table_queue.storage,
      watch_id
  );
  assign in_follow_queue = places(
      u_dut.u_follow_queue.count,
      u_dut.u_follow_queue.read_pointer,
      u_dut.u_follow_queue.storage,
      watch_id
  );
  assign in_again_queue = places(
      u_dut.u_again_queue.count,
      u_dut.u_again_queue.read_pointer,
      u_dut.u_again_queue.storage,
      watch_id
  );
  assign watch_op = u_dut.entry[watch_id].op;
  assign watch_staged = mem_req_valid && u_dut.mem_stage_id == watch_id;
  assign watch_staged_key = watch_staged && !u_dut.mem_stage_line;
  assign watch_staged_line = watch_staged && u_dut.mem_stage_line;
  assign expect_line = watch_snapped && !watch_deciding && watch_op == WB_STATE_LINE;
  assign expect_table = watch_snapped && !watch_deciding
      && !(watch_op inside {WB_STATE_LINE, WB_NONE}) && !watch_holds_again;
  assign expect_result = (watch_written || watch_answered
      || (watch_snapped && !watch_deciding && watch_op == WB_NONE))
      && !watch_job_due && !watch_job_out && !watch_again && !watch_release_due;

  h_watch_steps :
  assert property (@(posedge clk) !rst_n || ((watch_armed || (!watch_requested && !watch_left))
      && (watch_requested || (!watch_snapped && snap_due == '0 && watch_writes == '0))
      && (snap_due == '0 || (watch_requested && !watch_snapped && watch_live))
      && snap_due != 2'd3 && (!watch_left || watch_snapped)
      && (!watch_requested || snap_due != '0 || watch_snapped)
      && (!watch_deciding || (watch_snapped && watch_writes == '0))
      && (!watch_written || (watch_writes == 2'd1 && !watch_answered && !watch_follow))
      && (!watch_answered || watch_writes == 2'd1 + 2'(watch_follow))
      && (!watch_follow || (watch_writes != '0 && watch_snapped && !watch_deciding))
      && !(watch_job_due && watch_job_out)
      && (!(watch_job_due || watch_job_out) || ((watch_answered || watch_holds_again)
      && watch_snapped && !watch_deciding))
      && (!watch_release_due || (watch_holds_again && !watch_answered && watch_snapped
      && !watch_deciding && !watch_job_due && !watch_job_out && watch_writes == '0))
      && (watch_armed || (!watch_refused && !watch_after_release && !watch_release_due))
      && (!watch_after_release || watch_refused)
      && (!(watch_job_due || watch_job_out) || watch_job_end || watch_refused)
      && (!watch_refused || watch_after_release || ((watch_job_due || watch_job_out)
      && watch_answered && !watch_job_end))
      && (!watch_holds_again || !watch_snapped || watch_deciding || (!watch_answered
      && !watch_follow && !watch_written && watch_writes == '0 && (watch_release_due
      || ((watch_job_due || watch_job_out) && !watch_job_end))))
      && (!watch_again || (!watch_requested && !watch_snapped && !watch_job_due
      && !watch_job_out && !watch_release_due && watch_live))));

  for (genvar queue = 0; queue < 6; queue++) begin : g_queue
    logic [1:0] count;
    logic       read_pointer;
    logic       write_pointer;
    logic       in_ready;
    logic       out_valid;

    if (queue == 0) begin : g_waiting
      assign count = u_dut.u_waiting.count;
      assign read_pointer = u_dut.u_waiting.read_pointer;
      assign write_pointer = u_dut.u_waiting.write_pointer;
      assign in_ready = u_dut.u_waiting.in_ready;
      assign out_valid = u_dut.u_waiting.out_valid;
    end else if (queue == 1) begin : g_mem
      assign count = u_dut.u_mem_queue.count;
      assign read_pointer = u_dut.u_mem_queue.read_pointer;
      assign write_pointer = u_dut.u_mem_queue.write_pointer;
      assign in_ready = u_dut.u_mem_queue.in_ready;
      assign out_valid = u_dut.u_mem_queue.out_valid;
    end else if (queue == 2) begin : g_table
      assign count = u_dut.u_table_queue.count;
      assign read_pointer = u_dut.u_table_queue.read_pointer;
      assign write_pointer = u_dut.u_table_queue.write_pointer;
      assign in_ready = u_dut.u_table_queue.in_ready;
      assign out_valid = u_dut.u_table_queue.out_valid;
    end else if (queue == 3) begin : g_notice
      assign count = u_dut.u_notice_queue.count;
      assign read_pointer = u_dut.u_notice_queue.read_pointer;
      assign write_pointer = u_dut.u_notice_queue.write_pointer;
      assign in_ready = u_dut.u_notice_queue.in_ready;
      assign out_valid = u_dut.u_notice_queue.out_valid;
    end else if (queue == 5) begin : g_follow
      assign count = u_dut.u_follow_queue.count;
      assign read_pointer = u_dut.u_follow_queue.read_pointer;
      assign write_pointer = u_dut.u_follow_queue.write_pointer;
      assign in_ready = u_dut.u_follow_queue.in_ready;
      assign out_valid = u_dut.u_follow_queue.out_valid;
    end else begin : g_again
      assign count = u_dut.u_again_queue.count;
      assign read_pointer = u_dut.u_again_queue.read_pointer;
      assign write_pointer = u_dut.u_again_queue.write_pointer;
      assign in_ready = u_dut.u_again_queue.in_ready;
      assign out_valid = u_dut.u_again_queue.out_valid;
    end

    h_queue_flags :
    assert property (@(posedge clk) !rst_n || (count <= 2'd2 && in_ready == (count != 2'd2)
        && out_valid == (count != '0) && write_pointer == (read_pointer ^ count[0])));
  end

  // Every entry sits in at most one place of its work, and a free one in none
  for (genvar id = 0; id < ENTRIES; id++) begin : g_place
    logic [1:0] mem_places;
    logic [1:0] table_places;
    logic [1:0] notice_places;
    logic [1:0] again_places;
    logic [1:0] follow_places;
    logic [1:0] waiting_places;
    logic       table_op;
    logic       early;
    logic       staged_line;

    assign waiting_places = places(
        u_dut.u_waiting.count, u_dut.u_waiting.read_pointer, u_dut.u_waiting.storage, ID_W'(id)
    );
    assign early = (u_dut.request_valid && u_dut.request_id == ID_W'(id)) || waiting_places != '0
        || (u_dut.decide_valid && u_dut.decide_id == ID_W'(id));
    assign mem_places = places(
        u_dut.u_mem_queue.count,
        u_dut.u_mem_queue.read_pointer,
        u_dut.u_mem_queue.storage,
        ID_W'(id)
    );
    assign table_places = places(
        u_dut.u_table_queue.count,
        u_dut.u_table_queue.read_pointer,
        u_dut.u_table_queue.storage,
        ID_W'(id)
    );
    assign notice_places = places(
        u_dut.u_notice_queue.count,
        u_dut.u_notice_queue.read_pointer,
        u_dut.u_notice_queue.storage,
        ID_W'(id)
    );
    assign again_places = places(
        u_dut.u_again_queue.count,
        u_dut.u_again_queue.read_pointer,
        u_dut.u_again_queue.storage,
        ID_W'(id)
    );
    assign follow_places = places(
        u_dut.u_follow_queue.count,
        u_dut.u_follow_queue.read_pointer,
        u_dut.u_follow_queue.storage,
        ID_W'(id)
    );
    assign table_op = !(u_dut.entry[id].op inside {WB_STATE_LINE, WB_NONE});
    assign staged_line = mem_req_valid && u_dut.mem_stage_line && u_dut.mem_stage_id == ID_W'(id);

    h_notice_place :
    assert property (@(posedge clk) !rst_n
        || (notice_places == 2'(u_dut.notice_pending[id])
        && (u_dut.busy[id] || !u_dut.notice_pending[id])));

    // A job is due in the output register until an engine takes it, and
    // open until it ends
    logic job_here;

    assign job_here = u_dut.job_out && u_dut.busy[id] && !u_dut.result_sent[id]
        && u_dut.job_engine == u_dut.entry[id].engine
        && u_dut.job_cell == u_dut.entry[id].cell_index;

    h_job_place :
    assert property (@(posedge clk) !rst_n
        || ((!job_open[id] || u_dut.job_wait[id])
        && (!u_dut.job_wait[id] || job_open[id] != job_here)
        && (!job_here || (u_dut.job_wait[id] && u_dut.job_end == u_dut.job_ends[id]))
        && (!u_dut.job_wait[id] || (u_dut.busy[id] && !u_dut.result_sent[id]
        && !u_dut.notice_pending[id]
        && 32'(u_dut.entry[id].engine) < ENGINES))
        && (!u_dut.busy[id] || 32'(u_dut.entry[id].engine) < ENGINES)
        && (!u_dut.notice_pending[id]
        || u_dut.entry[id].op inside {WB_DELETE, WB_HALF_OPEN_DEL})
        && (!u_dut.busy[id] || early || !u_dut.entry[id].ending
        || (u_dut.entry[id].op == WB_HALF_OPEN_DEL && !u_dut.entry[id].parking
        && !u_dut.notice_pending[id]))));

    h_work_place :
    assert property (@(posedge clk) !rst_n || (4'(mem_places) + 4'(table_places)
        + 4'(follow_places) + 4'(staged_line)
        + 4'(u_dut.table_sent[id]) + 4'(u_dut.result_ready[id] || u_dut.result_sent[id])
        + 4'(u_dut.decide_valid && u_dut.decide_id == ID_W'(id))
        + 4'(u_dut.request_valid && u_dut.request_id == ID_W'(id)) + 4'(waiting_places)
        + 4'(u_dut.job_wait[id]) + 4'(again_places) + 4'(u_dut.release_due[id]) <= 4'd1
        && (!u_dut.release_due[id] || (u_dut.busy[id] && !u_dut.result_sent[id]
        && !u_dut.notice_pending[id] && 32'(u_dut.entry[id].engine) < ENGINES))
        && (!early || (u_dut.busy[id] && !u_dut.notice_pending[id]))
        && (again_places == '0 || (u_dut.busy[id] && !u_dut.notice_pending[id]))
        && mem_places <= 2'd1 && table_places <= 2'd1 && follow_places <= 2'd1
        && (follow_places == '0 || u_dut.entry[id].op inside {WB_HALF_OPEN, WB_HALF_OPEN_DEL})
        && (mem_places == '0 || u_dut.entry[id].op == WB_STATE_LINE)
        && (!staged_line || u_dut.entry[id].op == WB_STATE_LINE)
        && (table_places == '0 && !u_dut.table_sent[id] || table_op)
        && table_open[id] == u_dut.table_sent[id]
        && (u_dut.busy[id] || (mem_places == '0 && table_places == '0 && follow_places == '0
        && !staged_line && !u_dut.table_sent[id] && !u_dut.result_ready[id]))));
  end

  // The request stage holds a key line only while its entry heads the queue,
  // and takes its tag from the entry it holds
  h_mem_stage :
  assert property (@(posedge clk) !rst_n || !mem_req_valid
      || (mem_req.tag == TAG_W'(u_dut.mem_stage_id) && u_dut.busy[u_dut.mem_stage_id]
      && (u_dut.mem_stage_line || (u_dut.mem_head_valid
      && u_dut.mem_head == u_dut.mem_stage_id
      && !u_dut.created_pending[u_dut.mem_stage_id]))));

  h_table_base :
  assert property (@(posedge clk) first_cycle || u_dut.table_line_base_q == table_line_base);

  h_snapshots_in_flight :
  assert property (@(posedge clk) !rst_n || ((snap_read & (snap_read - 1'b1)) == '0
      && (snap_rsp_valid & (snap_rsp_valid - 1'b1)) == '0
      && u_dut.u_waiting.count == 2'(snap_read != '0) + 2'(snap_rsp_valid != '0)));

  h_watch_entry :
  assert property (@(posedge clk) !rst_n || !watch_live || (u_dut.busy[watch_id]
      && u_dut.entry[watch_id].engine == watched.engine
      && u_dut.entry[watch_id].cell_index == watched.cell_index
      && u_dut.entry[watch_id].gen == watched.gen
      && (!u_dut.result_sent[watch_id] || watch_done_now)));

  h_watch_request :
  assert property (@(posedge clk) !rst_n || !watch_live || watch_requested
      || (watch_again && in_again_queue != '0)
      || (u_dut.request_valid && u_dut.request_id == watch_id
      && snap_req_engine == watched.engine && snap_req_cell == watched.cell_index));

  h_watch_again :
  assert property (@(posedge clk) !rst_n || !watch_live
      || (in_again_queue == 2'(watch_again && !(u_dut.request_valid
      && u_dut.request_id == watch_id))
      && (watch_again || watch_requested || (u_dut.request_valid
      && u_dut.request_id == watch_id))));

  h_watch_job :
  assert property (@(posedge clk) !rst_n || !watch_live
      || (32'(watched.engine) < ENGINES
      && u_dut.job_wait[watch_id] == (watch_job_due || watch_job_out)
      && u_dut.release_due[watch_id] == watch_release_due
      && u_dut.refused[watch_id] == watch_refused
      && job_open[watch_id] == watch_job_out
      && (!u_dut.job_wait[watch_id] || u_dut.job_ends[watch_id] == watch_job_end)
      && (!watch_snapped || watch_deciding || u_dut.entry[watch_id].ending == (watch_follow
      && !watch_follow_park && !watch_answered))));

  h_watch_waiting :
  assert property (@(posedge clk) !rst_n || !watch_live || (in_waiting == 2'(snap_due != '0)
      && (snap_due != 2'd1 || (snap_rsp_valid[watched.engine]
      && u_dut.u_waiting.storage[u_dut.u_waiting.read_pointer] == watch_id))
      && (snap_due != 2'd2 || (snap_read[watched.engine]
      && u_dut.u_waiting.storage[!u_dut.u_waiting.write_pointer] == watch_id))));

  h_watch_created :
  assert property (@(posedge clk) !rst_n || !watch_live || !watch_snapped || watch_deciding
      || watch_op != WB_STATE_LINE || watch_written
      || u_dut.created_pending[watch_id] == (watch_snap.record.key_line.flags[1] && !watch_created
      && !watch_staged_key));

  h_watch_stage :
  assert property (@(posedge clk) !rst_n || !watch_live || !watch_staged || (expect_line
      && !watch_written && line_write_due && mem_req.write && (u_dut.mem_stage_line
      ? (!(watch_snap.record.key_line.flags[1] && !watch_created) && mem_req.strobe == '1
      && mem_req.data == sent_record.state_line
      && mem_req.line == table_line_base + HBM_LINE_ADDR_W'({watch_snap.slot, 1'b1}))
      : (watch_snap.record.key_line.flags[1] && !watch_created
      && mem_req.strobe == LINE_BYTES'(64'h3FC)
      && mem_req.data == LINE_W'(watch_snap.record.key_line)
      && mem_req.line == table_line_base + HBM_LINE_ADDR_W'({watch_snap.slot, 1'b0})))));

  h_watch_created_done :
  assert property (@(posedge clk) !rst_n || !watch_created || (watch_armed && watch_snapped
      && (watch_left || (!watch_deciding && watch_op == WB_STATE_LINE
      && watch_snap.record.key_line.flags[1]))));

  h_watch_decide :
  assert property (@(posedge clk) !rst_n || !watch_live || !watch_deciding
      || (u_dut.decide_valid && u_dut.decide_id == watch_id
      && u_dut.decide_created == watch_snap.record.key_line.flags[1]
      && u_dut.decide_state == snap_state
      && u_dut.decide_untracked == watch_snap.record.state_line.flags.untracked
      && u_dut.decide_slot_valid == watch_snap.slot_valid
      && u_dut.decide_slot == watch_snap.slot));

  h_watch_record :
  assert property (@(posedge clk) !rst_n || !watch_live || !watch_snapped
      || (u_dut.record[watch_id] == watch_snap.record
      && u_dut.entry[watch_id].snap_slot_valid == watch_snap.slot_valid
      && u_dut.entry[watch_id].snap_slot == watch_snap.slot));

  h_watch_op :
  assert property (@(posedge clk) !rst_n || !watch_live || !watch_snapped || watch_deciding
      || (u_dut.entry[watch_id].line == table_line_base
      + HBM_LINE_ADDR_W'({watch_snap.slot, 1'b1})
      && u_dut.entry[watch_id].parking == ((watch_follow && watch_follow_park) || watch_parks)
      && (watch_follow ? (watch_op == (watch_follow_park ? WB_HALF_OPEN : WB_HALF_OPEN_DEL)
      && !snap_untracked && snap_state != FLOW_CLOSED && !snap_half_open
      && !watch_snap.slot_valid && !watch_after_release)
      : watch_parks ? watch_op == WB_HALF_OPEN
      : snap_untracked ? watch_op == (watch_snap.slot_valid ? WB_DELETE : WB_NONE)
      : snap_state == FLOW_CLOSED ? watch_op inside {WB_NONE, WB_DELETE, WB_HALF_OPEN_DEL}
      : snap_half_open ? watch_op == WB_HALF_OPEN
      : watch_snap.slot_valid ? watch_op == WB_STATE_LINE : watch_op == WB_INSERT)));

  h_watch_result :
  assert property (@(posedge clk) !rst_n || !watch_live || !watch_snapped || watch_deciding
      || ((watch_answered || watch_follow) ? (u_dut.result_slot_valid[watch_id] == watch_answer_slot_valid
      && u_dut.result_slot[watch_id] == watch_answer_slot)
      : (u_dut.result_slot_valid[watch_id] == watch_snap.slot_valid
      && u_dut.result_slot[watch_id] == watch_snap.slot)));

  h_watch_queues :
  assert property (@(posedge clk) !rst_n || !watch_live
      || (in_mem_queue == 2'(expect_line && !watch_written && !watch_staged_line)
      && in_table_queue == 2'(expect_table && watch_writes == '0)
      && u_dut.table_sent[watch_id] == (expect_table && !watch_answered
      && watch_writes == 2'd1 + 2'(watch_follow))
      && in_follow_queue == 2'(watch_follow && watch_writes == 2'd1)
      && table_open[watch_id] == u_dut.table_sent[watch_id]
      && (watch_writes != '0) == (watch_written || watch_answered || watch_follow
      || (expect_table && u_dut.table_sent[watch_id]))
      && (!watch_written || expect_line) && (!watch_answered || expect_table)
      && (expect_result ? (u_dut.result_ready[watch_id] || u_dut.result_sent[watch_id])
      : (!u_dut.result_ready[watch_id] && !u_dut.result_sent[watch_id]))));

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  c_line_done :
  cover property (@(posedge clk) rst_n && watch_done_now && watch_written);

  c_table_done :
  cover property (@(posedge clk) rst_n && watch_done_now && watch_answered);

  c_none_done :
  cover property (@(posedge clk) rst_n && watch_done_now && watch_writes == '0);

  c_follow_done :
  cover property (@(posedge clk) rst_n && watch_done_now && watch_follow);

  c_release_done :
  cover property (@(posedge clk) rst_n && watch_done_now && watch_follow && watch_follow_park
      && watch_snapped && watch_job_due == 1'b0 && u_dut.entry[watch_id].parking);

  c_again :
  cover property (@(posedge clk) rst_n && watch_request_now && watch_again);

  c_park_after_release :
  cover property (@(posedge clk) rst_n && watch_done_now && watch_parks && watch_answered);

  c_release_again :
  cover property (@(posedge clk) rst_n && watch_release_take_now);

  c_end_done :
  cover property (@(posedge clk) rst_n && watch_done_now && watch_job_end
      && watch_answered && !watch_follow);

  c_two_in_flight :
  cover property (@(posedge clk) rst_n && u_dut.busy == '1);

endmodule
