// =============================================================================
// hd_bind_wb_fv_chk.sv: write-back proof properties for simulation
// =============================================================================

// The simulator follows every entry, where the proof follows one chosen
// command. Snapshot answers are matched to requests in request order. A
// release job sends its command back for a second snapshot, which starts a
// new round of writes. After the release job of a refused insert, that round
// parks the context, or asks for another release job when the snapshot holds
// segments again.
module hd_bind_wb_fv_chk
  import hd_pkg::*;
#(
    parameter  int ENTRIES = 16,
    localparam int ID_W    = $clog2(ENTRIES)
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic            [HBM_LINE_ADDR_W-1:0] table_line_base,
    input logic                                  cmd_valid,
    input logic                                  cmd_ready,
    input hd_wb_cmd_t                            cmd,
    input logic            [           ID_W-1:0] free_id,
    input logic            [        ENGINES-1:0] snap_req_valid,
    input logic            [        ENGINES-1:0] snap_req_ready,
    input logic            [       ENGINE_W-1:0] snap_req_engine,
    input logic            [         CELL_W-1:0] snap_req_cell,
    input logic            [        ENGINES-1:0] snap_rsp_valid,
    input hd_snapshot_t    [        ENGINES-1:0] snap_rsp,
    input logic                                  mem_req_valid,
    input logic                                  mem_req_ready,
    input hd_mem_req_t                           mem_req,
    input logic                                  ftab_req_valid,
    input logic                                  ftab_req_ready,
    input hd_ftab_wb_t                           ftab_req,
    input logic                                  ftab_rsp_valid,
    input hd_ftab_wb_rsp_t                       ftab_rsp,
    input logic                                  done_valid,
    input hd_wb_done_t                           done,
    input logic            [        ENGINES-1:0] job_valid,
    input logic            [         CELL_W-1:0] job_cell,
    input logic                                  job_end,
    input logic                                  job_done_valid,
    input logic            [       ENGINE_W-1:0] job_done_engine,
    input logic            [         CELL_W-1:0] job_done_cell
);

  localparam int ENGINE_ROWS = 1 << ENGINE_W;
  localparam int ORDER_DEPTH = 4;

  // ---------------------------------------------------------------------------
  // Commands, requests and snapshots
  // ---------------------------------------------------------------------------
  logic                                      cmd_take;
  logic                                      request_fire;
  logic                                      snap_any;
  hd_snapshot_t                              snap_merged;
  logic                                      pending_valid;
  hd_wb_cmd_t                                pending_cmd;
  logic         [       ID_W-1:0]            pending_id;
  logic         [       ID_W-1:0]            order         [ORDER_DEPTH];
  logic         [   ENGINE_W-1:0]            order_engine  [ORDER_DEPTH];
  logic         [            1:0]            order_write;
  logic         [            1:0]            order_read;
  logic         [ENGINE_ROWS-1:0][CELLS-1:0] in_flight;
  logic                                      request_again;
  logic         [       ID_W-1:0]            request_id;

  assign cmd_take     = cmd_valid && cmd_ready;
  assign request_fire = (snap_req_valid & snap_req_ready) != '0;
  assign snap_any     = snap_rsp_valid != '0;

  always_comb begin
    snap_merged = '0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (snap_rsp_valid[engine]) begin
        snap_merged = snap_merged | snap_rsp[engine];
      end
    end
  end

  // A command waits here until its request goes out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid <= 1'b0;
    end else if (cmd_take) begin
      pending_valid <= 1'b1;
    end else if (request_fire) begin
      pending_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_take) begin
      pending_cmd <= cmd;
      pending_id  <= free_id;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_write <= '0;
      order_read  <= '0;
      in_flight   <= '0;
    end else begin
      if (request_fire) begin
        order[order_write]        <= request_id;
        order_engine[order_write] <= snap_req_engine;
        order_write               <= order_write + 1'b1;
      end
      if (snap_any) begin
        order_read <= order_read + 1'b1;
      end
      if (done_valid) begin
        in_flight[done.engine][done.cell_index] <= 1'b0;
      end
      if (cmd_take) begin
        in_flight[cmd.engine][cmd.cell_index] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  logic         [ENTRIES-1:0]             live;
  hd_wb_cmd_t   [ENTRIES-1:0]             command;
  logic         [ENTRIES-1:0]             snapped;
  hd_snapshot_t [ENTRIES-1:0]             snapshot;
  logic         [ENTRIES-1:0][       1:0] writes;
  logic         [ENTRIES-1:0]             created_written;
  logic                                   mem_created;
  logic         [ENTRIES-1:0]             written;
  logic         [ENTRIES-1:0]             answered;
  logic         [ENTRIES-1:0]             answer_slot_valid;
  logic         [ENTRIES-1:0][SLOT_W-1:0] answer_slot;
  logic         [ENTRIES-1:0]             follow_pending;
  logic         [ENTRIES-1:0]             follow_sent;
  logic         [ENTRIES-1:0]             follow_park;
  logic                                   answer_follow;
  logic                                   answer_park;
  logic                                   mem_fire;
  logic                                   table_fire;
  logic         [   ID_W-1:0]             mem_id;
  logic         [   ID_W-1:0]             table_id;
  logic         [   ID_W-1:0]             answer_id;
  logic         [   ID_W-1:0]             snap_id;
  logic                                   done_found;
  logic         [   ID_W-1:0]             done_id;
  logic         [ENTRIES-1:0]             job_due;
  logic         [ENTRIES-1:0]             job_due_end;
  logic         [ENTRIES-1:0]             refused;
  logic                                   snap_parks;
  logic                                   snap_releases;
  logic         [ENTRIES-1:0]             job_out;
  logic         [ENTRIES-1:0]             again;
  logic                                   answer_job;
  logic                                   answer_job_end;
  logic                                   job_take;
  logic                                   job_found;
  logic         [   ID_W-1:0]             job_id;
  logic                                   job_done_found;
  logic         [   ID_W-1:0]             job_done_id;

  assign mem_fire = mem_req_valid && mem_req_ready;
  assign table_fire = ftab_req_valid && ftab_req_ready;
  assign mem_id = ID_W'(mem_req.tag);
  assign table_id = ID_W'(ftab_req.id);
  assign answer_id = ID_W'(ftab_rsp.id);
  assign snap_id = order[order_read];

  // An insert refused for a TCP flow is followed by its park, unless the
  // flow holds segments, which its cell first releases in a job. A TCP
  // insert that found no place ends the flow in a job of its cell, after the
  // removal of the entry of a parked context.
  logic answer_tcp;
  logic answer_holding;
  logic answer_parked;
  logic answer_insert_full;

  assign answer_tcp = snapshot[answer_id].record.state_line.state != FLOW_UDP;
  assign answer_holding = snapshot[answer_id].record.state_line.holder_valid;
  assign answer_parked = snapshot[answer_id].record.state_line.flags.parked;
  assign answer_insert_full = ftab_rsp_valid && !follow_sent[answer_id] && !refused[answer_id] &&
      ftab_rsp.table_full && answer_tcp;

  // The round after the release job of a refused insert
  assign snap_parks = refused[snap_id] && insert_due_of(snap_merged);
  assign snap_releases = snap_any && snap_parks && snap_merged.record.state_line.holder_valid;
  assign answer_park = ftab_rsp.refused;
  assign answer_follow = answer_insert_full && (ftab_rsp.refused ? !answer_holding :
      answer_parked);
  assign answer_job = (answer_insert_full && (ftab_rsp.refused ? answer_holding :
      !answer_parked)) || (ftab_rsp_valid && follow_sent[answer_id] && !follow_park[answer_id]);
  assign answer_job_end = !(answer_insert_full && ftab_rsp.refused);

  // One write-back per cell: jobs, their ends and second requests name it
  always_comb begin
    job_take       = job_valid != '0;
    job_found      = 1'b0;
    job_id         = '0;
    job_done_found = 1'b0;
    job_done_id    = '0;
    request_again  = 1'b0;
    request_id     = pending_id;
    for (int id = 0; id < ENTRIES; id++) begin
      if (live[id] && job_valid[command[id].engine] && command[id].cell_index == job_cell) begin
        job_found = 1'b1;
        job_id    = ID_W'(id);
      end
      if (live[id] && command[id].engine == job_done_engine &&
          command[id].cell_index == job_done_cell) begin
        job_done_found = 1'b1;
        job_done_id    = ID_W'(id);
      end
      if (again[id] && command[id].engine == snap_req_engine &&
          command[id].cell_index == snap_req_cell) begin
        request_again = 1'b1;
        request_id    = ID_W'(id);
      end
    end
  end

  // R3 leaves at most one live entry per cell
  always_comb begin
    done_found = 1'b0;
    done_id    = '0;
    for (int id = 0; id < ENTRIES; id++) begin
      if (live[id] && command[id].engine == done.engine
          && command[id].cell_index == done.cell_index) begin
        done_found = 1'b1;
        done_id    = ID_W'(id);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live           <= '0;
      snapped        <= '0;
      writes         <= '0;
      created_written <= '0;
      written        <= '0;
      answered       <= '0;
      follow_pending <= '0;
      follow_sent    <= '0;
      job_due        <= '0;
      job_out        <= '0;
      again          <= '0;
      refused        <= '0;
    end else begin
      if (done_valid && done_found) begin
        live[done_id] <= 1'b0;
      end
      if (cmd_take) begin
        live[free_id]           <= 1'b1;
        snapped[free_id]        <= 1'b0;
        writes[free_id]         <= '0;
        created_written[free_id] <= 1'b0;
        written[free_id]        <= 1'b0;
        answered[free_id]       <= 1'b0;
        follow_pending[free_id] <= 1'b0;
        follow_sent[free_id]    <= 1'b0;
        job_due[free_id]        <= 1'b0;
        job_out[free_id]        <= 1'b0;
        again[free_id]          <= 1'b0;
        refused[free_id]        <= 1'b0;
      end
      if (ftab_rsp_valid && answer_job) begin
        job_due[answer_id] <= 1'b1;
      end
      if (answer_insert_full && ftab_rsp.refused && answer_holding) begin
        refused[answer_id] <= 1'b1;
      end
      if (snap_releases) begin
        job_due[snap_id] <= 1'b1;
      end
      if (job_take && job_found) begin
        job_due[job_id] <= 1'b0;
        job_out[job_id] <= 1'b1;
      end
      if (job_done_valid && job_done_found) begin
        job_out[job_done_id] <= 1'b0;
        again[job_done_id]   <= !job_due_end[job_done_id];
      end
      if (request_fire && request_again) begin
        again[request_id]          <= 1'b0;
        snapped[request_id]        <= 1'b0;
        writes[request_id]         <= '0;
        written[request_id]        <= 1'b0;
        answered[request_id]       <= 1'b0;
        follow_pending[request_id] <= 1'b0;
        follow_sent[request_id]    <= 1'b0;
      end
      if (snap_any) begin
        snapped[snap_id] <= 1'b1;
      end
      if (mem_fire && mem_created) begin
        created_written[mem_id] <= 1'b1;
      end else if (mem_fire) begin
        writes[mem_id]  <= writes[mem_id] + 1'b1;
        written[mem_id] <= 1'b1;
      end
      if (table_fire) begin
        writes[table_id] <= writes[table_id] + 1'b1;
      end
      if (ftab_rsp_valid) begin
        answered[answer_id] <= 1'b1;
        follow_pending[answer_id] <= answer_follow;
      end
      if (table_fire && follow_pending[table_id]) begin
        follow_sent[table_id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_take) begin
      command[free_id] <= cmd;
    end
    if (snap_any) begin
      snapshot[snap_id] <= snap_merged;
    end
    if (ftab_rsp_valid) begin
      answer_slot_valid[answer_id] <= ftab_rsp.slot_valid && !ftab_rsp.table_full;
      answer_slot[answer_id]       <= ftab_rsp.slot;
      if (answer_follow) begin
        follow_park[answer_id] <= answer_park;
      end
      if (answer_job) begin
        job_due_end[answer_id] <= answer_job_end;
      end
    end
    if (snap_releases) begin
      job_due_end[snap_id] <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Expected writes
  // ---------------------------------------------------------------------------
  function automatic logic untracked_of(hd_snapshot_t snap);
    return snap.record.state_line.flags.untracked || snap.record.state_line.state == FLOW_UNTRACKED;
  endfunction

  function automatic logic insert_due_of(hd_snapshot_t snap);
    return !untracked_of(snap) && !snap.slot_valid && !(
        snap.record.state_line.state inside {FLOW_CLOSED, FLOW_NEW, FLOW_SYN_SENT, FLOW_SYN_RCVD});
  endfunction

  function automatic logic line_due_of(hd_snapshot_t snap);
    return !untracked_of(snap) && snap.slot_valid && !(
        snap.record.state_line.state inside {FLOW_CLOSED, FLOW_NEW, FLOW_SYN_SENT, FLOW_SYN_RCVD});
  endfunction

  // Records in HBM never carry the parked bit, and a park carries it with no
  // holder
  function automatic hd_record_t sent_record(hd_snapshot_t snap, logic park);
    hd_record_t record;
    record = snap.record;
    record.state_line.flags.parked = park;
    if (park) begin
      record.state_line.holder_valid = 1'b0;
      record.state_line.holder = '0;
    end
    return record;
  endfunction

  hd_snapshot_t mem_snap;
  hd_snapshot_t table_snap;
  hd_snapshot_t done_snap;
  logic         table_follow;
  logic         table_refused;
  logic         table_park;
  logic         line_ok;
  logic         table_ok;
  logic         done_write_ok;
  logic         done_slot_ok;

  assign mem_snap = snapshot[mem_id];
  assign table_snap = snapshot[table_id];
  assign done_snap = snapshot[done_id];
  // A snapshot marked by key-line flag 1 writes created into its key line,
  // once, ahead of its state line
  localparam int KEY_LINE_CREATED = 1;
  localparam logic [LINE_BYTES-1:0] CREATED_STROBE = LINE_BYTES'(64'h3FC);

  assign mem_created = mem_snap.record.key_line.flags[KEY_LINE_CREATED] &&
      !created_written[mem_id];
  assign line_ok = line_due_of(
      mem_snap
  ) && mem_req.write && (mem_created ? (mem_req.strobe == CREATED_STROBE &&
      mem_req.data == LINE_W'(mem_snap.record.key_line) &&
      mem_req.line == table_line_base + HBM_LINE_ADDR_W'({mem_snap.slot, 1'b0})) :
      (mem_req.data == sent_record(
      mem_snap, 1'b0
  ).state_line && mem_req.line == table_line_base + HBM_LINE_ADDR_W'({mem_snap.slot, 1'b1})));
  assign table_follow = follow_pending[table_id];
  assign table_refused = refused[table_id] && insert_due_of(table_snap);
  assign table_park = (table_follow && follow_park[table_id]) || table_refused;
  assign table_ok = (!untracked_of(
      table_snap
  ) || (table_snap.slot_valid && ftab_req.op == WB_DELETE)) && !line_due_of(
      table_snap
  ) && ftab_req.engine == command[table_id].engine &&
      ftab_req.cell_index == command[table_id].cell_index && ftab_req.record == sent_record(
      table_snap, table_park
  ) && (!table_follow || ftab_req.op == (table_park ? WB_HALF_OPEN : WB_HALF_OPEN_DEL)) &&
      (!table_refused || (ftab_req.op == WB_HALF_OPEN && !table_snap.record.state_line.holder_valid)) &&
      ftab_req.slot_valid == table_snap.slot_valid && ftab_req.slot == table_snap.slot;
  assign done_write_ok = snapped[done_id] && done.gen == command[done_id].gen
      && !follow_pending[done_id] && !job_due[done_id] && !job_out[done_id] && !again[done_id]
      && (written[done_id] || answered[done_id] || (writes[done_id] == '0
      && !line_due_of(
      done_snap
  ) && (untracked_of(
      done_snap
  ) || done_snap.record.state_line.state == FLOW_CLOSED)));
  assign done_slot_ok = written[done_id]
      ? (done.slot_valid == done_snap.slot_valid && done.slot == done_snap.slot)
      : !answered[done_id] || (done.slot_valid == answer_slot_valid[done_id]
      && (!done.slot_valid || done.slot == answer_slot[done_id]));

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_snap_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_fire |-> request_again || (pending_valid && snap_req_engine == pending_cmd.engine
      && snap_req_cell == pending_cmd.cell_index))
  else $error("snapshot request for another cell than the command's");

  a_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_take |-> $onehot(job_valid) && job_found && job_due[job_id] &&
      job_end == job_due_end[job_id])
  else $error("job for a cell whose write-back asks for none, or of the wrong kind");

  a_job_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_done_valid |-> job_done_found && job_out[job_done_id])
  else $error("job end for a cell with no job out");

  a_snap_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_any |-> order_read != order_write && snap_rsp_valid[order_engine[order_read]])
  else $error("snapshot answer out of request order");

  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_fire || table_fire |-> (!mem_fire || writes[mem_id] == '0)
      && (!table_fire || writes[table_id] == '0 || (follow_pending[table_id] && !follow_sent[table_id]))
      && (!mem_fire || !table_fire || mem_id != table_id))
  else $error("context written twice for one command");

  a_write_after_snap :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_fire || table_fire |-> (!mem_fire || (live[mem_id] && snapped[mem_id]))
      && (!table_fire || (live[table_id] && snapped[table_id])))
  else $error("write before the command's snapshot");

  a_line_write :
  assert property (@(posedge clk) disable iff (!rst_n) mem_fire |-> line_ok)
  else $error("state-line write does not carry its snapshot");

  a_table_write :
  assert property (@(posedge clk) disable iff (!rst_n) table_fire |-> table_ok)
  else $error("flow-table operation does not carry its snapshot");

  a_done_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> in_flight[done.engine][done.cell_index] && done_found)
  else $error("result for a cell with no command in flight");

  a_done_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> done_write_ok)
  else $error("result before its write was accepted");

  a_done_slot :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> done_slot_ok)
  else $error("result slot differs from the write's");

endmodule

bind hd_bind_wb hd_bind_wb_fv_chk #(
    .ENTRIES(ENTRIES)
) u_fv_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .table_line_base(table_line_base),
    .cmd_valid      (cmd_valid),
    .cmd_ready      (cmd_ready),
    .cmd            (cmd),
    .free_id        (free_id),
    .snap_req_valid (snap_req_valid),
    .snap_req_ready (snap_req_ready),
    .snap_req_engine(snap_req_engine),
    .snap_req_cell  (snap_req_cell),
    .snap_rsp_valid (snap_rsp_valid),
    .snap_rsp       (snap_rsp),
    .mem_req_valid  (mem_req_valid),
    .mem_req_ready  (mem_req_ready),
    .mem_req        (mem_req),
    .ftab_req_valid (ftab_req_valid),
    .ftab_req_ready (ftab_req_ready),
    .ftab_req       (ftab_req),
    .ftab_rsp_valid (ftab_rsp_valid),
    .ftab_rsp       (ftab_rsp),
    .done_valid     (done_valid),
    .done           (done),
    .job_valid      (job_valid),
    .job_cell       (job_cell),
    .job_end        (job_end),
    .job_done_valid (job_done_valid),
    .job_done_engine(job_done_engine),
    .job_done_cell  (job_done_cell)
);
