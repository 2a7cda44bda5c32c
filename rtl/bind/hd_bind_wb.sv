// =============================================================================
// hd_bind_wb.sv: write-back snapshot, decision and result
// =============================================================================

// Each command takes an entry that holds its snapshot until the result has
// gone to the manager and the teardown notice, if any, to hd_age. Queues carry
// entry numbers only. Snapshot responses are taken in request order, which
// holds because every engine answers in the same number of cycles.
module hd_bind_wb
  import hd_pkg::*;
#(
    parameter int ENTRIES = 16,
    localparam int ID_W = $clog2(ENTRIES)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [HBM_LINE_ADDR_W-1:0] table_line_base,

    // Commands from the manager
    input  logic       cmd_valid,
    output logic       cmd_ready,
    input  hd_wb_cmd_t cmd,

    // Snapshots, one port per engine
    output logic         [ ENGINES-1:0] snap_req_valid,
    input  logic         [ ENGINES-1:0] snap_req_ready,
    output logic         [ENGINE_W-1:0] snap_req_engine,
    output logic         [  CELL_W-1:0] snap_req_cell,
    input  logic         [ ENGINES-1:0] snap_rsp_valid,
    input  hd_snapshot_t [ ENGINES-1:0] snap_rsp,

    // Jobs of a cell during its write-back, and their ends
    output logic         [ ENGINES-1:0] job_valid,
    output logic         [  CELL_W-1:0] job_cell,
    output logic                        job_end,
    input  logic                        job_done_valid,
    input  logic         [ENGINE_W-1:0] job_done_engine,
    input  logic         [  CELL_W-1:0] job_done_cell,

    // Expiry outcome from the completion path
    input logic                expire_valid,
    input logic [ENGINE_W-1:0] expire_engine,
    input logic [  CELL_W-1:0] expire_cell,

    // Context deliveries, which start a residency
    input logic                dlv_valid,
    input logic [ENGINE_W-1:0] dlv_engine,
    input logic [  CELL_W-1:0] dlv_cell,

    // State-line writes
    output logic        mem_req_valid,
    input  logic        mem_req_ready,
    output hd_mem_req_t mem_req,
    output logic        mem_rsp_ready,

    // Flow table operations
    output logic            ftab_req_valid,
    input  logic            ftab_req_ready,
    output hd_ftab_wb_t     ftab_req,
    input  logic            ftab_rsp_valid,
    // The answer's engine and cell are only checked against the entry
    /* verilator lint_off UNUSEDSIGNAL */
    input  hd_ftab_wb_rsp_t ftab_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Teardown notices
    output logic         teardown_valid,
    input  logic         teardown_ready,
    output hd_teardown_t teardown_notice,

    // Slots of holding flows whose insert was taken, to the segment store
    output logic                 note_valid,
    input  logic                 note_ready,
    output logic [ HOLDER_W-1:0] note_holder,
    output logic [FLOW_ID_W-1:0] note_flow_id,
    output logic [   SLOT_W-1:0] note_slot,

    // Results
    output logic        done_valid,
    output hd_wb_done_t done,

    output logic stat_state_write,
    output logic stat_teardown
);

  typedef struct packed {
    logic [ENGINE_W-1:0]        engine;
    logic [CELL_W-1:0]          cell_index;
    logic [GEN_W-1:0]           gen;
    hd_wb_op_e                  op;
    logic                       snap_slot_valid;
    logic [SLOT_W-1:0]          snap_slot;
    hd_end_reason_e             reason;
    logic [HBM_LINE_ADDR_W-1:0] line;
    logic                       parking;
    logic                       ending;
  } entry_t;

  // Key line flag of a snapshot whose created must be written, and the
  // strobe of created, bytes 2 to 9
  localparam int KEY_LINE_CREATED = 1;
  localparam logic [LINE_BYTES-1:0] CREATED_STROBE = LINE_BYTES'(64'h3FC);

  // Records in HBM never carry the parked bit
  function automatic hd_state_line_t parked_cleared(hd_state_line_t line);
    hd_state_line_t result;
    result              = line;
    result.flags.parked = 1'b0;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  // The flow table echoes an entry number of WB_ID_W bits
  if (ID_W > WB_ID_W) begin : g_bad_entries
    $error("hd_bind_wb: ENTRIES needs more than WB_ID_W bits");
  end

  entry_t     [ENTRIES-1:0]             entry;
  hd_record_t [ENTRIES-1:0]             record;
  logic       [ENTRIES-1:0]             busy;
  logic       [ENTRIES-1:0]             result_ready;
  logic       [ENTRIES-1:0]             result_sent;
  logic       [ENTRIES-1:0]             notice_pending;
  logic       [ENTRIES-1:0]             note_due;
  logic       [ENTRIES-1:0]             job_wait;
  logic       [ENTRIES-1:0]             job_ends;
  logic       [ENTRIES-1:0]             refused;
  logic       [ENTRIES-1:0]             release_due;
  logic       [ENTRIES-1:0]             job_match;
  logic                                 job_done_found;
  logic       [   ID_W-1:0]             job_done_id;
  logic       [ENTRIES-1:0]             result_slot_valid;
  logic       [ENTRIES-1:0][SLOT_W-1:0] result_slot;

  logic                                 free_found;
  logic       [   ID_W-1:0]             free_id;
  logic                                 cmd_take;

  hd_prio_enc #(
      .N(ENTRIES)
  ) u_free (
      .request(~busy),
      .index  (free_id),
      .found  (free_found)
  );

  // ---------------------------------------------------------------------------
  // Snapshot request
  // ---------------------------------------------------------------------------

  logic            request_valid;
  logic [ID_W-1:0] request_id;
  logic            request_fire;
  logic            request_free;
  logic            again_valid;
  logic [ID_W-1:0] again_id;
  logic            again_take;

  // An entry whose release job has ended takes its snapshot again, ahead
  // of new commands
  assign request_fire = (snap_req_valid & snap_req_ready) != '0;
  assign request_free = !request_valid || request_fire;
  assign again_take = again_valid && request_free;
  assign cmd_ready = rst_n && free_found && request_free && !again_valid;
  assign cmd_take = cmd_valid && cmd_ready;

  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      snap_req_valid[engine] = request_valid && (snap_req_engine == ENGINE_W'(engine));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid <= 1'b0;
    end else if (cmd_take || again_take) begin
      request_valid <= 1'b1;
    end else if (request_fire) begin
      request_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (again_take) begin
      request_id      <= again_id;
      snap_req_engine <= entry[again_id].engine;
      snap_req_cell   <= entry[again_id].cell_index;
    end else if (cmd_take) begin
      request_id      <= free_id;
      snap_req_engine <= cmd.engine;
      snap_req_cell   <= cmd.cell_index;
    end
  end

  // Entries waiting for their snapshot, in request order
  logic            waiting_valid;
  logic [ID_W-1:0] waiting_id;
  logic            waiting_ready;
  logic            snap_any;

  assign snap_any = snap_rsp_valid != '0;

  /* verilator lint_off PINCONNECTEMPTY */
  // Occupancy is bounded by the entry count, so the FIFO never refuses
  hd_fifo #(
      .WIDTH(ID_W),
      .DEPTH(ENTRIES)
  ) u_waiting (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (request_fire),
      .in_ready (waiting_ready),
      .in_data  (request_id),
      .out_valid(waiting_valid),
      .out_ready(snap_any),
      .out_data (waiting_id),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Snapshot capture
  // ---------------------------------------------------------------------------

  hd_snapshot_t snap_merged;

  always_comb begin
    snap_merged = '0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (snap_rsp_valid[engine]) begin
        snap_merged = snap_merged | snap_rsp[engine];
      end
    end
  end

  logic                        decide_valid;
  logic           [  ID_W-1:0] decide_id;
  hd_flow_state_e              decide_state;
  logic                        decide_untracked;
  logic                        decide_rst;
  logic                        decide_slot_valid;
  logic           [SLOT_W-1:0] decide_slot;
  logic                        decide_created;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decide_valid <= 1'b0;
    end else begin
      decide_valid <= snap_any;
    end
  end

  always_ff @(posedge clk) begin
    if (snap_any) begin
      decide_id <= waiting_id;
      decide_state <= snap_merged.record.state_line.state;
      decide_untracked <= snap_merged.record.state_line.flags.untracked;
      decide_rst        <= snap_merged.record.state_line.dir0.flags.rst_seen ||
          snap_merged.record.state_line.dir1.flags.rst_seen;
      decide_slot_valid <= snap_merged.slot_valid;
      decide_slot <= snap_merged.slot;
      decide_created <= snap_merged.record.key_line.flags[KEY_LINE_CREATED];
      record[waiting_id] <= snap_merged.record;
    end
  end

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------

  // Rows for every engine number, so an index never passes the end
  localparam int ENGINE_ROWS = 1 << ENGINE_W;

  logic           [    ENGINE_ROWS-1:0][CELLS-1:0] expired;
  logic           [    ENGINE_ROWS-1:0][CELLS-1:0] ended;
  logic           [       ENGINE_W-1:0]            decide_engine;
  logic           [         CELL_W-1:0]            decide_cell;
  logic                                            decide_expired;
  logic                                            decide_ended;
  hd_wb_op_e                                       decide_op;
  logic                                            decide_notice;
  hd_end_reason_e                                  decide_reason;
  logic           [HBM_LINE_ADDR_W-1:0]            decide_line;

  assign decide_engine  = entry[decide_id].engine;
  assign decide_cell    = entry[decide_id].cell_index;
  assign decide_expired = expired[decide_engine][decide_cell];
  assign decide_ended   = ended[decide_engine][decide_cell];

  always_comb begin
    decide_notice = 1'b0;
    if (decide_untracked || decide_state == FLOW_UNTRACKED) begin
      // A context untracked by a failed record read keeps the slot of the
      // record it found on the second read, and that record is deleted so
      // the flow's later frames find none
      decide_op = decide_slot_valid ? WB_DELETE : WB_NONE;
    end else if (decide_state == FLOW_CLOSED && decide_ended) begin
      // A frame that joined the cell during the teardown's write-back brings
      // the closed context back. Its record is deleted and its flow end sent.
      decide_op = WB_NONE;
    end else if (decide_state == FLOW_CLOSED) begin
      decide_op     = decide_slot_valid ? WB_DELETE : WB_HALF_OPEN_DEL;
      decide_notice = 1'b1;
    end else if (decide_state inside {FLOW_NEW, FLOW_SYN_SENT, FLOW_SYN_RCVD}) begin
      decide_op = WB_HALF_OPEN;
    end else if (decide_slot_valid) begin
      decide_op = WB_STATE_LINE;
    end else begin
      decide_op = WB_INSERT;
    end

    if (decide_rst) begin
      decide_reason = END_RST;
    end else if (decide_expired) begin
      decide_reason = END_EXPIRY;
    end else begin
      decide_reason = END_FIN;
    end
  end

  // The table base comes straight from a port, so it is registered ahead of
  // the adder. A new base takes effect one cycle after it is written.
  logic [HBM_LINE_ADDR_W-1:0] table_line_base_q;

  always_ff @(posedge clk) begin
    table_line_base_q <= table_line_base;
  end

  // State line of slot s: table base + 128 s + 64
  assign decide_line = table_line_base_q + HBM_LINE_ADDR_W'({decide_slot, 1'b1});

  // An insert refused once is not sent again. The snapshot after its release
  // job parks the context, or asks for another job when a frame that
  // rejoined the cell was held meanwhile.
  logic decide_refused;
  logic decide_park;
  logic decide_release;

  assign decide_refused = refused[decide_id] && (decide_op == WB_INSERT);
  assign decide_park    = decide_refused && !record[decide_id].state_line.holder_valid;
  assign decide_release = decide_valid && decide_refused &&
      record[decide_id].state_line.holder_valid;

  logic decide_to_mem;
  logic decide_to_table;
  logic decide_to_age;
  logic decide_finished;

  assign decide_to_mem   = decide_valid && (decide_op == WB_STATE_LINE);
  assign decide_to_table = decide_valid && !(decide_op inside {WB_STATE_LINE, WB_NONE}) &&
      !decide_release;
  assign decide_to_age   = decide_valid && decide_notice;
  assign decide_finished = decide_valid && (decide_op == WB_NONE);

  // Expired cells; a new expiry outcome wins over the clear of a decision
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expired <= '0;
    end else begin
      if (decide_valid) begin
        expired[decide_engine][decide_cell] <= 1'b0;
      end
      if (expire_valid) begin
        expired[expire_engine][expire_cell] <= 1'b1;
      end
    end
  end

  // Cells whose teardown was decided in this residency. A delivery starts the
  // next residency. It is registered, because the cell's first write-back
  // comes many cycles after it.
  logic                dlv_seen;
  logic [ENGINE_W-1:0] dlv_seen_engine;
  logic [  CELL_W-1:0] dlv_seen_cell;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dlv_seen <= 1'b0;
    end else begin
      dlv_seen <= dlv_valid;
    end
  end

  always_ff @(posedge clk) begin
    dlv_seen_engine <= dlv_engine;
    dlv_seen_cell   <= dlv_cell;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ended <= '0;
    end else begin
      if (dlv_seen) begin
        ended[dlv_seen_engine][dlv_seen_cell] <= 1'b0;
      end
      if (decide_valid && decide_notice) begin
        ended[decide_engine][decide_cell] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Work queues
  // ---------------------------------------------------------------------------

  logic               mem_head_valid;
  logic [   ID_W-1:0] mem_head;
  logic               mem_fire;
  logic               mem_load;
  logic               mem_line_load;
  logic               mem_line_fire;
  logic               mem_stage_line;
  logic [   ID_W-1:0] mem_stage_id;
  hd_mem_req_t        mem_next;
  logic               mem_created;
  logic [ENTRIES-1:0] created_pending;
  logic               mem_queue_ready;
  logic               table_head_valid;
  logic [   ID_W-1:0] table_head;
  logic               table_fire;
  logic               table_queue_ready;
  logic               notice_head_valid;
  logic [   ID_W-1:0] notice_head;
  logic               notice_fire;
  logic               notice_queue_ready;
  logic               again_push;
  logic               again_queue_ready;
  logic [ENTRIES-1:0] table_sent;
  logic [   ID_W-1:0] answer_id;
  logic               follow_head_valid;
  logic [   ID_W-1:0] follow_head;
  logic               follow_fire;
  logic               follow_queue_ready;
  logic               follow_push;
  logic               follow_park;
  logic               table_pick_follow;
  logic               table_follow;
  logic               table_locked;
  logic               table_locked_follow;
  logic [   ID_W-1:0] table_id;
  logic               answer_insert;

  assign mem_fire    = mem_req_valid && mem_req_ready;
  assign table_fire  = ftab_req_valid && ftab_req_ready && !table_follow;
  assign follow_fire = ftab_req_valid && ftab_req_ready && table_follow;
  assign notice_fire = teardown_valid && teardown_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  // Each queue holds an entry at most once, so none of them can refuse
  hd_fifo #(
      .WIDTH(ID_W),
      .DEPTH(ENTRIES)
  ) u_mem_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (decide_to_mem),
      .in_ready (mem_queue_ready),
      .in_data  (decide_id),
      .out_valid(mem_head_valid),
      .out_ready(mem_line_load),
      .out_data (mem_head),
      .count    ()
  );

  hd_fifo #(
      .WIDTH(ID_W),
      .DEPTH(ENTRIES)
  ) u_table_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (decide_to_table),
      .in_ready (table_queue_ready),
      .in_data  (decide_id),
      .out_valid(table_head_valid),
      .out_ready(table_fire),
      .out_data (table_head),
      .count    ()
  );

  // Second operations after an insert's answer: a park or a removal
  hd_fifo #(
      .WIDTH(ID_W),
      .DEPTH(ENTRIES)
  ) u_follow_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (follow_push),
      .in_ready (follow_queue_ready),
      .in_data  (answer_id),
      .out_valid(follow_head_valid),
      .out_ready(follow_fire),
      .out_data (follow_head),
      .count    ()
  );

  hd_fifo #(
      .WIDTH(ID_W),
      .DEPTH(ENTRIES)
  ) u_notice_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (decide_to_age),
      .in_ready (notice_queue_ready),
      .in_data  (decide_id),
      .out_valid(notice_head_valid),
      .out_ready(notice_fire),
      .out_data (notice_head),
      .count    ()
  );

  // Entries whose release job has ended, for their second snapshot
  hd_fifo #(
      .WIDTH(ID_W),
      .DEPTH(ENTRIES)
  ) u_again_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (again_push),
      .in_ready (again_queue_ready),
      .in_data  (job_done_id),
      .out_valid(again_valid),
      .out_ready(again_take),
      .out_data (again_id),
      .count    ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // The flow table may answer out of order, because a refused insert is
  // answered at once. Each answer names its entry, and the checker tracks
  // which entries wait for one.
  assign answer_id = ID_W'(ftab_rsp.id);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_sent <= '0;
    end else begin
      for (int id = 0; id < ENTRIES; id++) begin
        if (ftab_req_valid && ftab_req_ready && table_id == ID_W'(id)) begin
          table_sent[id] <= 1'b1;
        end else if (ftab_rsp_valid && answer_id == ID_W'(id)) begin
          table_sent[id] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // State-line write
  // ---------------------------------------------------------------------------

  assign mem_rsp_ready = 1'b1;

  // A context that took a reused slot writes created into its key line
  // ahead of its state line. The table base is 256-byte aligned, so the key
  // line is the state line with bit 0 clear.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      created_pending <= '0;
    end else begin
      for (int id = 0; id < ENTRIES; id++) begin
        if (decide_to_mem && decide_id == ID_W'(id)) begin
          created_pending[id] <= decide_created;
        end else if (mem_load && mem_head == ID_W'(id)) begin
          created_pending[id] <= 1'b0;
        end
      end
    end
  end

  assign mem_created   = created_pending[mem_head];
  assign mem_load      = mem_head_valid && (!mem_req_valid || mem_req_ready);
  assign mem_line_load = mem_load && !mem_created;
  assign mem_line_fire = mem_fire && mem_stage_line;

  always_comb begin
    mem_next                 = '0;
    mem_next.write           = 1'b1;
    mem_next.line            = entry[mem_head].line;
    mem_next.lines_minus_one = '0;
    mem_next.tag             = TAG_W'(mem_head);
    mem_next.group_last      = 1'b1;
    mem_next.strobe          = '1;
    mem_next.data            = parked_cleared(record[mem_head].state_line);
    if (mem_created) begin
      mem_next.line   = {entry[mem_head].line[HBM_LINE_ADDR_W-1:1], 1'b0};
      mem_next.strobe = CREATED_STROBE;
      mem_next.data   = record[mem_head].key_line;
    end
  end

  // Request stage. The key line and state line select feeds a register so
  // that the port is driven from a flop. The result of an entry waits for
  // the state line to leave the stage.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_req_valid <= 1'b0;
    end else if (mem_load) begin
      mem_req_valid <= 1'b1;
    end else if (mem_fire) begin
      mem_req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (mem_load) begin
      mem_req        <= mem_next;
      mem_stage_line <= !mem_created;
      mem_stage_id   <= mem_head;
    end
  end

  // ---------------------------------------------------------------------------
  // Flow table operation
  // ---------------------------------------------------------------------------

  // The spare bits of the hash field are not passed on
  /* verilator lint_off UNUSEDSIGNAL */
  hd_key_hashes_t table_hashes;
  /* verilator lint_on UNUSEDSIGNAL */

  // Second operations go first, and a request on the port keeps its pick
  // until it is taken
  assign table_pick_follow = follow_head_valid;
  assign table_follow = table_locked ? table_locked_follow : table_pick_follow;
  assign table_id = table_follow ? follow_head : table_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_locked <= 1'b0;
    end else begin
      table_locked <= ftab_req_valid && !ftab_req_ready;
    end
    table_locked_follow <= table_follow;
  end

  assign table_hashes   = record[table_id].key_line.hashes;
  assign ftab_req_valid = table_follow ? follow_head_valid : table_head_valid;

  // The parked bit goes out only with a park, which holds no segments
  always_comb begin
    ftab_req                   = '0;
    ftab_req.op                = entry[table_id].op;
    ftab_req.engine            = entry[table_id].engine;
    ftab_req.cell_index        = entry[table_id].cell_index;
    ftab_req.slot_valid        = entry[table_id].snap_slot_valid;
    ftab_req.slot              = entry[table_id].snap_slot;
    ftab_req.bucket1           = table_hashes.bucket1;
    ftab_req.bucket2           = table_hashes.bucket2;
    ftab_req.fp                = table_hashes.fp;
    ftab_req.record            = record[table_id];
    ftab_req.record.state_line = parked_cleared(record[table_id].state_line);
    ftab_req.id                = WB_ID_W'(table_id);
    if (entry[table_id].parking) begin
      ftab_req.record.state_line.flags.parked = 1'b1;
      ftab_req.record.state_line.holder_valid = 1'b0;
      ftab_req.record.state_line.holder       = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Refused inserts and parked flows
  // ---------------------------------------------------------------------------

  // A refused TCP insert parks its context in the half-open table. A parked
  // context holds no segments, so one that holds them first has its cell
  // release them in a job, and the new snapshot that follows the job is
  // parked. A TCP insert that finds no place ends the flow untracked in a
  // job of its cell, which releases its segments and spans. A parked entry
  // of that flow is removed first, so it is not retried again.
  logic            answer_full;
  logic            answer_tcp;
  logic            answer_holding;
  logic            answer_parked;
  logic            answer_job;
  logic            answer_end;
  logic            answer_push;
  logic            release_found;
  logic [ID_W-1:0] release_id;
  logic            release_take;
  logic            job_push;
  logic [ID_W-1:0] job_id;
  logic            job_push_end;

  assign answer_insert  = entry[answer_id].op == WB_INSERT;
  assign answer_full    = ftab_rsp_valid && answer_insert && ftab_rsp.table_full;
  assign answer_tcp     = record[answer_id].state_line.state != FLOW_UDP;
  assign answer_holding = record[answer_id].state_line.holder_valid;
  assign answer_parked  = record[answer_id].state_line.flags.parked;
  assign follow_park    = ftab_rsp.refused && !answer_holding;
  assign follow_push    = answer_full && answer_tcp && (ftab_rsp.refused ? !answer_holding :
      answer_parked);

  // Jobs: a release at a refused insert of a holding flow, an end at an
  // insert without a place or at the removal of the parked entry after it
  assign answer_job = answer_full && answer_tcp && (ftab_rsp.refused ? answer_holding :
      !answer_parked);
  assign answer_end = ftab_rsp_valid && entry[answer_id].ending;
  assign answer_push = answer_job || answer_end;

  // A release asked for by a decision waits while an answer pushes a job
  hd_prio_enc #(
      .N(ENTRIES)
  ) u_release_due (
      .request(release_due),
      .index  (release_id),
      .found  (release_found)
  );

  assign release_take = release_found && !answer_push;
  assign job_push = answer_push || release_take;
  assign job_id = answer_push ? answer_id : release_id;
  assign job_push_end = answer_push && (answer_end || !ftab_rsp.refused);

  // The job goes to the cell's engine from a register and is always taken
  logic                job_out;
  logic [ENGINE_W-1:0] job_engine;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_out <= 1'b0;
    end else begin
      job_out <= job_push;
    end
  end

  always_ff @(posedge clk) begin
    if (job_push) begin
      job_engine <= entry[job_id].engine;
      job_cell   <= entry[job_id].cell_index;
      job_end    <= job_push_end;
    end
  end

  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      job_valid[engine] = job_out && (job_engine == ENGINE_W'(engine));
    end
  end

  // A job's end names its cell, which has one write-back in progress
  always_comb begin
    for (int id = 0; id < ENTRIES; id++) begin
      job_match[id] = job_wait[id] && entry[id].engine == job_done_engine &&
          entry[id].cell_index == job_done_cell;
    end
  end

  hd_prio_enc #(
      .N(ENTRIES)
  ) u_job_match (
      .request(job_match),
      .index  (job_done_id),
      .found  (job_done_found)
  );

  assign again_push = job_done_valid && job_done_found && !job_ends[job_done_id];

  // ---------------------------------------------------------------------------
  // Teardown notice
  // ---------------------------------------------------------------------------

  assign teardown_valid = notice_head_valid;
  assign teardown_notice = '{
          reason: entry[notice_head].reason,
          slot_valid: entry[notice_head].snap_slot_valid,
          slot: entry[notice_head].snap_slot,
          record: record[notice_head]
      };

  // ---------------------------------------------------------------------------
  // Slot notes
  // ---------------------------------------------------------------------------

  // A snapshot that names a holder may come from a cell whose holds were
  // sent before its insert gave it a slot, so the store learns the slot
  // here. The entry stays until its note is taken, and the offer stays on
  // its entry while it waits.
  logic            answer_note;
  logic            note_found;
  logic [ID_W-1:0] note_pick;
  logic            note_held;
  logic [ID_W-1:0] note_held_id;
  logic [ID_W-1:0] note_id;
  logic            note_fire;

  assign answer_note = ftab_rsp_valid && answer_insert && ftab_rsp.slot_valid &&
      !ftab_rsp.table_full && answer_holding;

  hd_prio_enc #(
      .N(ENTRIES)
  ) u_note_due (
      .request(note_due),
      .index  (note_pick),
      .found  (note_found)
  );

  assign note_id = note_held ? note_held_id : note_pick;
  assign note_valid = note_held || note_found;
  assign note_fire = note_valid && note_ready;
  assign note_holder = record[note_id].state_line.holder;
  assign note_flow_id = record[note_id].key_line.flow_id;
  assign note_slot = result_slot[note_id];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      note_held <= 1'b0;
    end else begin
      note_held <= note_valid && !note_ready;
    end
  end

  always_ff @(posedge clk) begin
    note_held_id <= note_id;
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------

  logic [ENTRIES-1:0] send_grant;
  logic [   ID_W-1:0] send_id;
  logic               send_valid;

  hd_arb_rr #(
      .N(ENTRIES)
  ) u_send (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (result_ready),
      .advance    (send_valid),
      .grant      (send_grant),
      .grant_index(send_id),
      .grant_valid(send_valid)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else begin
      done_valid <= send_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (send_valid) begin
      done <= '{
          engine: entry[send_id].engine,
          cell_index: entry[send_id].cell_index,
          gen: entry[send_id].gen,
          slot_valid: result_slot_valid[send_id],
          slot: result_slot[send_id]
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy            <= '0;
      result_ready    <= '0;
      result_sent     <= '0;
      notice_pending  <= '0;
      note_due        <= '0;
      job_wait        <= '0;
      job_ends        <= '0;
      refused         <= '0;
      release_due     <= '0;
    end else begin
      for (int id = 0; id < ENTRIES; id++) begin
        if (cmd_take && free_id == ID_W'(id)) begin
          busy[id]            <= 1'b1;
          result_ready[id]    <= 1'b0;
          result_sent[id]     <= 1'b0;
          notice_pending[id]  <= 1'b0;
          note_due[id]        <= 1'b0;
          job_wait[id]        <= 1'b0;
          refused[id]         <= 1'b0;
        end else if (busy[id] && result_sent[id] && !notice_pending[id] && !note_due[id]) begin
          busy[id] <= 1'b0;
        end

        if ((decide_finished && decide_id == ID_W'(id)) ||
            (mem_line_fire && mem_stage_id == ID_W'(id)) ||
            (ftab_rsp_valid && !follow_push && !answer_push && answer_id == ID_W'(id)) ||
            (job_done_valid && job_done_found && job_ends[id] && job_done_id == ID_W'(id))) begin
          result_ready[id] <= 1'b1;
        end
        if (send_grant[id]) begin
          result_ready[id] <= 1'b0;
          result_sent[id]  <= 1'b1;
        end

        if (decide_to_age && decide_id == ID_W'(id)) begin
          notice_pending[id] <= 1'b1;
        end
        if (notice_fire && notice_head == ID_W'(id)) begin
          notice_pending[id] <= 1'b0;
        end

        if (answer_note && answer_id == ID_W'(id)) begin
          note_due[id] <= 1'b1;
        end else if (note_fire && note_id == ID_W'(id)) begin
          note_due[id] <= 1'b0;
        end

        if (job_push && job_id == ID_W'(id)) begin
          job_wait[id] <= 1'b1;
          job_ends[id] <= job_push_end;
        end
        if (answer_job && ftab_rsp.refused && answer_id == ID_W'(id)) begin
          refused[id] <= 1'b1;
        end
        if (decide_release && decide_id == ID_W'(id)) begin
          release_due[id] <= 1'b1;
        end else if (release_take && release_id == ID_W'(id)) begin
          release_due[id] <= 1'b0;
        end
        if (job_done_valid && job_done_found && job_done_id == ID_W'(id)) begin
          job_wait[id] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_take) begin
      entry[free_id].engine     <= cmd.engine;
      entry[free_id].cell_index <= cmd.cell_index;
      entry[free_id].gen        <= cmd.gen;
    end
    if (snap_any) begin
      entry[waiting_id].snap_slot_valid <= snap_merged.slot_valid;
      entry[waiting_id].snap_slot       <= snap_merged.slot;
    end
    if (decide_valid) begin
      entry[decide_id].parking     <= decide_park;
      entry[decide_id].ending      <= 1'b0;
      entry[decide_id].op          <= decide_park ? WB_HALF_OPEN : decide_op;
      entry[decide_id].reason      <= decide_reason;
      entry[decide_id].line        <= decide_line;
      result_slot_valid[decide_id] <= decide_slot_valid;
      result_slot[decide_id]       <= decide_slot;
    end
    if (ftab_rsp_valid) begin
      result_slot_valid[answer_id] <= ftab_rsp.slot_valid && !ftab_rsp.table_full;
      result_slot[answer_id]       <= ftab_rsp.slot;
    end
    if (follow_push) begin
      entry[answer_id].op      <= follow_park ? WB_HALF_OPEN : WB_HALF_OPEN_DEL;
      entry[answer_id].parking <= follow_park;
      entry[answer_id].ending  <= !follow_park;
    end
    if (answer_end) begin
      entry[answer_id].ending <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_state_write <= 1'b0;
      stat_teardown    <= 1'b0;
    end else begin
      stat_state_write <= mem_line_fire;
      stat_teardown    <= notice_fire;
    end
  end

endmodule
