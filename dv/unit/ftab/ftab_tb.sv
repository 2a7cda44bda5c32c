// =============================================================================
// ftab_tb.sv: flow table testbench with table model and checks
// =============================================================================

module ftab_tb #(
    parameter string TEST           = "lookup",
    parameter int    BBU            = 10,
    parameter int    HALF_SET_BITS  = 6,
    parameter int    FP_BUCKET_BITS = hd_pkg::BUCKET_BITS,
    parameter string SUFFIX         = "",
    parameter int    SEED           = 1
);
  import hd_pkg::*;
  import hd_ftab_pkg::*;

  localparam longint TABLE_LINE_BASE = 64'h0040_0000;
  localparam int WATCHDOG = 4_000_000;
  localparam logic [7:0] PROTO_TCP = 8'd6;
  localparam logic [7:0] PROTO_UDP = 8'd17;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Design and memory model
  // ---------------------------------------------------------------------------

  hd_cfg_t cfg;
  hd_ctx_req_if ctx_req ();
  hd_ctx_dlv_if ctx_dlv ();
  hd_ftab_wb_if wb ();
  hd_slot_task_if slot_task[2] ();
  hd_lookup_if control ();
  hd_ctl_done_if ctl_done ();
  hd_mem_if mem_ctx ();
  hd_mem_if mem_table ();
  hd_event_if event_out ();
  hd_slot_note_if slot_note ();
  logic clear_start;
  logic clear_busy;
  logic stat_insert;
  logic stat_remove;
  logic stat_table_full;
  logic stat_refused_insert;
  logic stat_half_open_hit;
  logic stat_untracked;
  logic [TIME_W-1:0] time_ns = '0;
  logic [LOAD_W-1:0] load_number = '0;
  logic stat_park_refused;

  // hd_ftab behind flat ports, so the tests can share a prebuilt part
  ftab_flat #(
      .HALF_SET_BITS (HALF_SET_BITS),
      .FP_BUCKET_BITS(FP_BUCKET_BITS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .ctx_req_valid      (ctx_req.valid),
      .ctx_req_ready      (ctx_req.ready),
      .ctx_req            (ctx_req.req),
      .ctx_dlv_valid      (ctx_dlv.valid),
      .ctx_dlv            (ctx_dlv.dlv),
      .wb_req_valid       (wb.req_valid),
      .wb_req_ready       (wb.req_ready),
      .wb_req             (wb.req),
      .wb_rsp_valid       (wb.rsp_valid),
      .wb_rsp             (wb.rsp),
      .task0_valid        (slot_task[0].valid),
      .task0_ready        (slot_task[0].ready),
      .task0_req          (slot_task[0].req),
      .task1_valid        (slot_task[1].valid),
      .task1_ready        (slot_task[1].ready),
      .task1_req          (slot_task[1].req),
      .control_valid      (control.valid),
      .control_ready      (control.ready),
      .control_req        (control.req),
      .ctl_done_valid     (ctl_done.valid),
      .ctl_done           (ctl_done.done),
      .ctx_mem_req_valid  (mem_ctx.req_valid),
      .ctx_mem_req_ready  (mem_ctx.req_ready),
      .ctx_mem_req        (mem_ctx.req),
      .ctx_mem_rsp_valid  (mem_ctx.rsp_valid),
      .ctx_mem_rsp_ready  (mem_ctx.rsp_ready),
      .ctx_mem_rsp        (mem_ctx.rsp),
      .table_mem_req_valid(mem_table.req_valid),
      .table_mem_req_ready(mem_table.req_ready),
      .table_mem_req      (mem_table.req),
      .table_mem_rsp_valid(mem_table.rsp_valid),
      .table_mem_rsp_ready(mem_table.rsp_ready),
      .table_mem_rsp      (mem_table.rsp),
      .event_valid        (event_out.valid),
      .event_ready        (event_out.ready),
      .event_rec          (event_out.event_rec),
      .note_valid         (slot_note.valid),
      .note_ready         (slot_note.ready),
      .note               (slot_note.note),
      .note_stamp         (slot_note.stamp),
      .clear_start        (clear_start),
      .clear_busy         (clear_busy),
      .stat_insert        (stat_insert),
      .stat_remove        (stat_remove),
      .stat_table_full    (stat_table_full),
      .stat_refused_insert(stat_refused_insert),
      .stat_half_open_hit (stat_half_open_hit),
      .stat_untracked     (stat_untracked),
      .time_ns            (time_ns),
      .load_number        (load_number),
      .stat_park_refused  (stat_park_refused)
  );

`ifdef FTAB_PRELOAD
  hd_tb_preload preload (.clk(clk));
`endif

  ftab_hbm #(
      .SEED(SEED)
  ) hbm (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctx       (mem_ctx),
      .table_port(mem_table)
  );

  // ---------------------------------------------------------------------------
  // Flow model
  // ---------------------------------------------------------------------------

  typedef struct {
    hd_key_t           key;
    logic [31:0]       flow_id;
    logic [BBU-1:0]    bucket1;
    logic [BBU-1:0]    bucket2;
    logic [3:0]        fp;
    hd_record_t        record;
    bit                in_table;
    logic [SLOT_W-1:0] slot;
  } flow_t;

  flow_t       flows               [$];
  int          errors = 0;
  hd_event_t   events              [$];
  int          deliveries_seen = 0;
  hd_ctx_dlv_t delivered           [int];

  function automatic void fail(string message);
    $display("ERROR %0t: %s", $time, message);
    errors++;
  endfunction

  function automatic hd_key_t random_key(bit tcp);
    hd_key_t key;
    key = '0;
    key.ip_version = 8'd4;
    key.addr_low = 128'($urandom);
    key.addr_high = 128'($urandom);
    key.port_low = 16'($urandom);
    key.port_high = 16'($urandom);
    key.protocol = tcp ? PROTO_TCP : PROTO_UDP;
    return key;
  endfunction

  // A flow with chosen or random hashes and a random record
  function automatic int new_flow(bit tcp, int bucket1 = -1, int bucket2 = -1, int fp = -1,
                                  int flow_id = -1);
    flow_t flow;
    hd_key_hashes_t hashes;
    flow.key = random_key(tcp);
    flow.flow_id = (flow_id >= 0) ? 32'(flow_id) : $urandom;
    flow.bucket1 = (bucket1 >= 0) ? BBU'(bucket1) : BBU'($urandom);
    flow.bucket2 = (bucket2 >= 0) ? BBU'(bucket2) : BBU'($urandom);
    flow.fp = (fp > 0) ? 4'(fp) : 4'($urandom_range(15, 1));
    flow.record = '0;
    flow.record.key_line.flags[KEY_LINE_VALID] = 1'b1;
    flow.record.key_line.key = flow.key;
    flow.record.key_line.flow_id = flow.flow_id;
    flow.record.key_line.created = {$urandom, $urandom};
    flow.record.state_line.state = tcp ? FLOW_ESTABLISHED : FLOW_UDP;
    flow.record.state_line.last_time = LAST_TIME_W'({$urandom, $urandom});
    flow.record.state_line.dir0.packets = $urandom;
    flow.record.state_line.dir1.packets = $urandom;
    flow.record.state_line.dir0.window = 16'($urandom);
    flow.record.state_line.dir0.next_seq = $urandom;
    flow.record.state_line.dir1.isn = $urandom;
    hashes = '0;
    hashes.fp = flow.fp;
    hashes.bucket1 = BUCKET_BITS'(flow.bucket1);
    hashes.bucket2 = BUCKET_BITS'(flow.bucket2);
    flow.record.key_line.hashes = hashes;
    flow.in_table = 1'b0;
    flow.slot = '0;
    flows.push_back(flow);
    flow_of_id[flow.flow_id] = flows.size() - 1;
    return flows.size() - 1;
  endfunction

  function automatic bit is_candidate(int index, logic [SLOT_W-1:0] slot);
    return (slot[BBU:1] == flows[index].bucket1) || (slot[BBU:1] == flows[index].bucket2);
  endfunction

  // The timer field belongs to the wheel and is checked against the notices,
  // so records are compared without it
  function automatic hd_record_t without_timer(hd_record_t record);
    record.key_line.timer_valid = 1'b0;
    record.key_line.timer_spare = '0;
    record.key_line.timer_tick  = '0;
    return record;
  endfunction

  function automatic hd_record_t memory_record(logic [SLOT_W-1:0] slot);
    hd_record_t record;
    record.key_line   = hbm.peek(TABLE_LINE_BASE + 2 * longint'(slot));
    record.state_line = hbm.peek(TABLE_LINE_BASE + 2 * longint'(slot) + 1);
    return without_timer(record);
  endfunction

  // ---------------------------------------------------------------------------
  // Slot notices
  // ---------------------------------------------------------------------------

  logic [31:0] note_slot_flow[logic [SLOT_W-1:0]];
  int          flow_of_id    [logic [31:0]];
  int          moves_seen = 0;
  int          moved_flows   [$];

  // The wheel's stamp steps now and then. Every key line the port takes must
  // carry a stamp the wheel gave shortly before, with the valid bit and both
  // strobes, and its insert or move notice the same stamp, in the order of
  // the writes. The requests reach this port a few cycles after the flow
  // table samples the stamp.
  typedef struct {
    logic [SLOT_W-1:0] slot;
    logic [15:0]       field;
  } key_write_t;

  logic       [TIMER_STAMP_W-1:0] wheel_stamp = '0;
  key_write_t                     key_writes   [$];
  int                             stamps_checked = 0;

  assign slot_note.stamp = wheel_stamp;

  always @(posedge clk) begin
    if ($urandom_range(15) == 0) wheel_stamp <= wheel_stamp + 1'b1;
    if (!rst_n) begin
      key_writes.delete();
    end else if (mem_table.req_valid && mem_table.req_ready && mem_table.req.write &&
                 !mem_table.req.line[0] && (mem_table.req.strobe[LINE_BYTES-2:2] == '1)) begin
      key_write_t entry;
      entry.slot  = SLOT_W'((longint'(mem_table.req.line) - longint'(TABLE_LINE_BASE)) / 2);
      entry.field = mem_table.req.data[15:0];
      if (mem_table.req.data[15:9] != 7'b1000_000 || mem_table.req.strobe[1:0] != 2'b11 ||
          TIMER_STAMP_W'(wheel_stamp - mem_table.req.data[TIMER_STAMP_W-1:0]) > 8) begin
        fail($sformatf("key line of slot %0d written with timer field %h, strobes %b, stamp %0d",
                       entry.slot, entry.field, mem_table.req.strobe[1:0], wheel_stamp));
      end
      key_writes.push_back(entry);
    end
  end

  function automatic void check_stamp(hd_slot_note_t note);
    key_write_t entry;
    if (key_writes.size() == 0) begin
      fail($sformatf("notice for slot %0d without a key line write", note.slot));
      return;
    end
    entry = key_writes.pop_front();
    if (entry.slot != note.slot || entry.field != {1'b1, 3'b000, 12'(note.stamp)}) begin
      fail($sformatf("notice for slot %0d stamp %0d, key line of slot %0d has timer field %h",
                     note.slot, note.stamp, entry.slot, entry.field));
    end
    stamps_checked++;
  endfunction

  always @(posedge clk) begin
    slot_note.ready <= $urandom_range(9) != 0;
    if (rst_n && slot_note.valid && slot_note.ready) begin
      case (slot_note.note.kind)
        NOTE_INSERT: begin
          check_stamp(slot_note.note);
          note_slot_flow[slot_note.note.slot] = slot_note.note.flow_id;
        end
        NOTE_MOVE: begin
          check_stamp(slot_note.note);
          moves_seen++;
          if (!note_slot_flow.exists(slot_note.note.old_slot) ||
              (note_slot_flow[slot_note.note.old_slot] != slot_note.note.flow_id)) begin
            fail($sformatf("move notice: flow %h was not in slot %0d", slot_note.note.flow_id,
                           slot_note.note.old_slot));
          end
          note_slot_flow[slot_note.note.slot] = slot_note.note.flow_id;
          if (flow_of_id.exists(slot_note.note.flow_id)) begin
            flows[flow_of_id[slot_note.note.flow_id]].slot = slot_note.note.slot;
            moved_flows.push_back(flow_of_id[slot_note.note.flow_id]);
          end
        end
        NOTE_REMOVE: begin
          note_slot_flow.delete(slot_note.note.slot);
        end
        default: begin
          fail("notice of unknown kind");
        end
      endcase
    end
  end

  // Every flow of the model is in exactly one of its candidate slots
  function automatic void check_table();
    for (int index = 0; index < flows.size(); index++) begin
      int copies = 0;
      logic [SLOT_W-1:0] slots[4];
      slots[0] = {flows[index].bucket1, 1'b0};
      slots[1] = {flows[index].bucket1, 1'b1};
      slots[2] = {flows[index].bucket2, 1'b0};
      slots[3] = {flows[index].bucket2, 1'b1};
      for (int candidate = 0; candidate < 4; candidate++) begin
        hd_record_t record = memory_record(slots[candidate]);
        if ((candidate >= 2) && (flows[index].bucket1 == flows[index].bucket2)) begin
          continue;
        end
        if (record.key_line.flags[KEY_LINE_VALID] && (record.key_line.key == flows[index].key)) begin
          copies++;
          flows[index].slot = slots[candidate];
          if (record != flows[index].record) begin
            fail($sformatf("flow %0d: record in slot %0d differs", index, slots[candidate]));
          end
        end
      end
      if (flows[index].in_table && (copies != 1)) begin
        fail($sformatf("flow %0d: %0d copies in the table", index, copies));
      end
      if (flows[index].in_table && (copies == 1) &&
          (!note_slot_flow.exists(flows[index].slot) ||
           (note_slot_flow[flows[index].slot] != flows[index].flow_id))) begin
        fail($sformatf("flow %0d: notices do not place it in slot %0d", index, flows[index].slot));
      end
      if (!flows[index].in_table && (copies != 0)) begin
        fail($sformatf("flow %0d: removed but found %0d copies", index, copies));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  initial begin
    ctx_req.valid = 1'b0;
    ctx_req.req = '0;
    wb.req_valid = 1'b0;
    wb.req = '0;
    control.ready = 1'b1;
    event_out.ready = 1'b1;
    clear_start = 1'b0;
    cfg = '0;
    cfg.table_base = HBM_ADDR_W'(TABLE_LINE_BASE << 6);
    cfg.table_bucket_bits = 5'(BBU);
  end

  // Hashes come in at full width, and the design keeps only the bits in use
  function automatic logic [BUCKET_BITS-1:0] full_bucket(logic [BBU-1:0] bucket);
    logic [BUCKET_BITS-1:0] wide;
    wide = BUCKET_BITS'($urandom);
    wide[BBU-1:0] = bucket;
    return wide;
  endfunction

  logic          task_valid[2] = '{1'b0, 1'b0};
  hd_slot_task_t task_req  [2] = '{'0, '0};
  logic          task_ready[2];

  for (genvar source = 0; source < 2; source++) begin : g_task_source
    assign slot_task[source].valid = task_valid[source];
    assign slot_task[source].req = task_req[source];
    assign task_ready[source] = slot_task[source].ready;
  end

  // Delivery and event monitors
  always @(posedge clk) begin
    if (rst_n && ctx_dlv.valid) begin
      delivered[{ctx_dlv.dlv.engine, ctx_dlv.dlv.cell_index}] = ctx_dlv.dlv;
      delivered[{ctx_dlv.dlv.engine, ctx_dlv.dlv.cell_index}].record =
          without_timer(ctx_dlv.dlv.record);
      deliveries_seen++;
    end
    if (rst_n && event_out.valid && event_out.ready) begin
      events.push_back(event_out.event_rec);
      $display("EVENT %0t: kind %0d reason %0d flow %h", $time, event_out.event_rec.hdr.kind,
               event_out.event_rec.hdr.reason, event_out.event_rec.hdr.flow_id);
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic table_clear();
    @(negedge clk);
    clear_start = 1'b1;
    @(negedge clk);
    clear_start = 1'b0;
    @(negedge clk);
    while (clear_busy) @(negedge clk);
    note_slot_flow.delete();
  endtask

  task automatic write_back(hd_wb_op_e op, int index, output hd_ftab_wb_rsp_t rsp,
                            input hd_record_t record_override = '0, input bit use_override = 0);
    hd_ftab_wb_t request;
    request = '0;
    request.op = op;
    request.engine = 5'd3;
    request.cell_index = 4'd7;
    request.slot_valid = flows[index].in_table;
    request.slot = flows[index].slot;
    request.bucket1 = full_bucket(flows[index].bucket1);
    request.bucket2 = full_bucket(flows[index].bucket2);
    request.fp = flows[index].fp;
    request.record = use_override ? record_override : flows[index].record;
    @(negedge clk);
    wb.req_valid = 1'b1;
    wb.req = request;
    @(posedge clk);
    while (!wb.req_ready) @(posedge clk);
    @(negedge clk);
    wb.req_valid = 1'b0;
    while (!wb.rsp_valid) @(posedge clk);
    rsp = wb.rsp;
    @(negedge clk);
  endtask

  task automatic insert(int index, output bit ok);
    hd_ftab_wb_rsp_t rsp;
    write_back(WB_INSERT, index, rsp);
    ok = rsp.slot_valid && !rsp.table_full;
    if (ok) begin
      if (!is_candidate(index, rsp.slot)) begin
        fail($sformatf("insert %0d: slot %0d is not a candidate", index, rsp.slot));
      end
      flows[index].in_table = 1'b1;
      flows[index].slot = rsp.slot;
      if (memory_record(rsp.slot) != flows[index].record) begin
        fail($sformatf("insert %0d: memory record differs at slot %0d", index, rsp.slot));
      end
    end
  endtask

  task automatic remove(int index);
    hd_ftab_wb_rsp_t rsp;
    write_back(WB_DELETE, index, rsp);
    flows[index].in_table = 1'b0;
    if (rsp.slot_valid || rsp.table_full) begin
      fail("delete: response carries a slot");
    end
  endtask

  // One context request; the delivery for its cell is returned. A nonzero
  // request time replaces the default timestamp.
  int next_cell = 0;
  logic [TIME_W-1:0] request_time = '0;

  task automatic request(int index, output hd_ctx_dlv_t dlv, input logic [7:0] flags = 8'h10,
                         input logic [31:0] seq = 0, input logic [31:0] ack = 0,
                         input bit reread = 0, input bit by_slot = 0, input bit dir = 0);
    hd_ctx_req_t req;
    int slot_cell = next_cell;
    next_cell = (next_cell + 1) % (ENGINES * CELLS);
    req = '0;
    req.engine = ENGINE_W'(slot_cell / CELLS);
    req.cell_index = CELL_W'(slot_cell % CELLS);
    req.reread = reread;
    req.key = flows[index].key;
    req.flow_id = flows[index].flow_id;
    req.bucket1 = full_bucket(flows[index].bucket1);
    req.bucket2 = full_bucket(flows[index].bucket2);
    req.fp = flows[index].fp;
    req.is_tcp = flows[index].key.protocol == PROTO_TCP;
    req.dir = dir;
    req.tcp_flags = flags;
    req.seq = seq;
    req.ack = ack;
    req.timestamp = (request_time != '0) ? request_time : 64'h1234_0000 + 64'(index);
    req.slot_valid = by_slot;
    req.slot = flows[index].slot;
    delivered.delete({req.engine, req.cell_index});
    @(negedge clk);
    ctx_req.valid = 1'b1;
    ctx_req.req   = req;
    @(posedge clk);
    while (!ctx_req.ready) @(posedge clk);
    @(negedge clk);
    ctx_req.valid = 1'b0;
    while (!delivered.exists({req.engine, req.cell_index})) @(posedge clk);
    dlv = delivered[{req.engine, req.cell_index}];
    @(negedge clk);
  endtask

  task automatic expect_found(int index, hd_ctx_src_e source = CTX_FROM_HBM);
    hd_ctx_dlv_t dlv;
    request(index, dlv, 8'h10, 0, 0, source == CTX_REREAD_FOUND);
    if (dlv.source != source) begin
      fail($sformatf("flow %0d: source %s, expected %s", index, dlv.source.name(), source.name()));
    end else if (!dlv.slot_valid || (dlv.slot != flows[index].slot)) begin
      fail(
          $sformatf(
          "flow %0d: slot %0d/%0d, expected %0d", index, dlv.slot_valid, dlv.slot, flows[index].slot
          ));
    end else if (dlv.record != flows[index].record) begin
      fail($sformatf("flow %0d: delivered record differs", index));
    end
  endtask

  task automatic expect_fresh(int index, logic [7:0] flags = 8'h10);
    hd_ctx_dlv_t dlv;
    request(index, dlv, flags);
    if (dlv.source != CTX_FRESH) begin
      fail($sformatf("flow %0d: source %s, expected CTX_FRESH", index, dlv.source.name()));
    end else if (dlv.slot_valid || (dlv.record.key_line.key != flows[index].key) ||
                 !dlv.record.key_line.flags[KEY_LINE_VALID] ||
                 (dlv.record.key_line.flow_id != flows[index].flow_id) ||
                 (dlv.record.state_line.state != FLOW_NEW)) begin
      fail($sformatf("flow %0d: fresh record wrong", index));
    end
  endtask

  // Half-open write-back of a flow in handshake
  function automatic hd_record_t handshake_record(int index, logic [31:0] initiator_isn,
                                                  logic [31:0] responder_isn);
    hd_record_t record = flows[index].record;
    record.state_line = '0;
    record.state_line.state = FLOW_SYN_RCVD;
    record.state_line.last_time = LAST_TIME_W'((record.key_line.created + 64'd5000) >> LAST_TIME_SHIFT);
    record.state_line.dir0.flags.isn_valid = 1'b1;
    record.state_line.dir0.isn = initiator_isn;
    record.state_line.dir0.next_seq = initiator_isn + 1;
    record.state_line.dir0.tcp_flags = 8'h02;
    record.state_line.dir0.packets = 1;
    record.state_line.dir1.flags.isn_valid = 1'b1;
    record.state_line.dir1.isn = responder_isn;
    record.state_line.dir1.next_seq = responder_isn + 1;
    record.state_line.dir1.tcp_flags = 8'h12;
    record.state_line.dir1.packets = 1;
    return record;
  endfunction

  task automatic half_open(int index, hd_record_t record);
    hd_ftab_wb_rsp_t rsp;
    write_back(WB_HALF_OPEN, index, rsp, record, 1'b1);
    if (rsp.slot_valid || rsp.table_full) begin
      fail("half-open write: response carries a slot");
    end
  endtask

  task automatic expect_half(int index, hd_record_t record, logic [7:0] flags = 8'h02);
    hd_ctx_dlv_t dlv;
    request(index, dlv, flags);
    if (dlv.source != CTX_FROM_HALF_OPEN) begin
      fail($sformatf("flow %0d: source %s, expected half-open", index, dlv.source.name()));
    end else if ((dlv.record.state_line != record.state_line) ||
                 (dlv.record.key_line.key != record.key_line.key) ||
                 (dlv.record.key_line.created != record.key_line.created)) begin
      fail($sformatf("flow %0d: half-open record differs", index));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_lookup();
    bit ok;
    hd_ctx_dlv_t dlv;
    for (int index = 0; index < 24; index++) begin
      void'(new_flow(index % 2));
      insert(index, ok);
      if (!ok) fail("insert refused");
    end
    for (int index = 0; index < 24; index++) begin
      expect_found(index);
    end
    for (int index = 24; index < 48; index++) begin
      void'(new_flow(1'b0));
      expect_fresh(index);
    end
    // A poisoned state line gives an untracked context with the slot whose
    // key line matched
    hbm.poisoned[TABLE_LINE_BASE+2*longint'(flows[5].slot)+1] = 1'b1;
    request(5, dlv);
    if (dlv.source != CTX_UNTRACKED || !dlv.slot_valid || dlv.slot != flows[5].slot) begin
      fail("read error not untracked with its slot");
    end
    check_table();
  endtask

  task automatic test_collide();
    bit ok;
    int first = new_flow(1'b1, 17, 40, 9, 32'h0BAD_F00D);
    int second = new_flow(1'b1, 17, 40, 9, 32'h0BAD_F00D);
    int third = new_flow(1'b1, 17, 40, 9, 32'h0BAD_F00D);
    insert(first, ok);
    insert(second, ok);
    expect_found(first);
    expect_found(second);
    expect_fresh(third);
    insert(third, ok);
    expect_found(third);
    expect_found(first);
    check_table();
  endtask

  task automatic test_insdel();
    bit ok;
    int flow = new_flow(1'b0);
    int other = new_flow(
        1'b0, int'(flows[flow].bucket1), int'(flows[flow].bucket2), int'(flows[flow].fp)
    );
    insert(flow, ok);
    insert(other, ok);
    expect_found(flow);
    remove(flow);
    expect_fresh(flow);
    expect_found(other);
    flows[flow].record.state_line.dir0.packets = 32'd77;
    insert(flow, ok);
    expect_found(flow);
    // An insert that finds its own key overwrites it
    flows[flow].record.state_line.dir0.packets = 32'd78;
    flows[flow].in_table = 1'b0;
    insert(flow, ok);
    expect_found(flow);
    check_table();
  endtask

  // A tree of full buckets four levels deep under the insert's two buckets
  task automatic build_tree(int levels_full, output int top_bucket1, output int top_bucket2,
                            input int first_bucket = 100);
    bit ok;
    int level_buckets[$];
    int next_buckets[$];
    int next_free = first_bucket;
    top_bucket1   = next_free++;
    top_bucket2   = next_free++;
    level_buckets = '{top_bucket1, top_bucket2};
    for (int level = 0; level < levels_full; level++) begin
      next_buckets = {};
      foreach (level_buckets[position]) begin
        for (int way = 0; way < 2; way++) begin
          int alternate = next_free++;
          int flow = new_flow(1'b0, level_buckets[position], alternate);
          next_buckets.push_back(alternate);
          insert(flow, ok);
          if (!ok || (flows[flow].slot[BBU:1] != BBU'(level_buckets[position]))) begin
            fail("tree flow not in its home bucket");
          end
        end
      end
      level_buckets = next_buckets;
    end
  endtask

  task automatic test_reloc();
    bit ok;
    int bucket1, bucket2, flow;
    int moved = 0;
    longint writes_before;
    logic [SLOT_W-1:0] old_slot[int];
    hd_ctx_dlv_t dlv;
    build_tree(4, bucket1, bucket2);
    flow = new_flow(1'b0, bucket1, bucket2);
    for (int index = 0; index < flows.size(); index++) begin
      if (flows[index].in_table) old_slot[index] = flows[index].slot;
    end
    writes_before = hbm.table_writes;
    insert(flow, ok);
    if (!ok) fail("relocation insert refused");
    wait_cycles(10);
    if (hbm.table_writes - writes_before != 10) begin
      fail($sformatf(
           "relocation wrote %0d lines, expected 10 (four moves)", hbm.table_writes - writes_before
           ));
    end
    check_table();
    for (int index = 0; index < flows.size(); index++) begin
      expect_found(index);
    end
    // A control task that read a slot before its flow moved finds the record
    foreach (old_slot[index]) begin
      logic [SLOT_W-1:0] new_slot = flows[index].slot;
      if (new_slot == old_slot[index]) continue;
      moved++;
      flows[index].slot = old_slot[index];
      request(index, dlv, 8'h10, 0, 0, 0, 1'b1);
      flows[index].slot = new_slot;
      if ((dlv.source != CTX_FROM_HBM) || !dlv.slot_valid || (dlv.slot != new_slot) ||
          (dlv.record != flows[index].record)) begin
        fail($sformatf("task lookup of flow %0d by its old slot: %s slot %0d", index,
                       dlv.source.name(), dlv.slot));
      end
    end
    if (moved != 4) fail($sformatf("%0d flows moved, expected 4", moved));
    reloc_beside_lookups();
    reloc_behind_mover();
  endtask

  task automatic test_full();
    bit ok;
    int flow;
    for (int index = 0; index < 4; index++) begin
      flow = new_flow(1'b0, 200, 201);
      insert(flow, ok);
      if (!ok) fail("filling insert refused");
    end
    flow = new_flow(1'b0, 201, 200);
    insert(flow, ok);
    wait_cycles(20);
    if (ok) fail("insert into full buckets accepted");
    if ((events.size() != 1) || (events[0].hdr.kind != EVENT_TABLE_FULL) ||
        (events[0].hdr.flow_id != flows[flow].flow_id)) begin
      fail("no table-full event");
    end
    check_table();
    for (int index = 0; index < 4; index++) begin
      expect_found(index);
    end
  endtask

  task automatic test_half();
    bit ok;
    hd_record_t records[6];
    int set_flows[6];
    for (int index = 0; index < 6; index++) begin
      set_flows[index] = new_flow(1'b1, -1, -1, -1, 32'h0000_0500 + index * (1 << HALF_SET_BITS));
      records[index]   = handshake_record(set_flows[index], $urandom, $urandom);
    end
    // Write and promote-to-lookup
    half_open(set_flows[0], records[0]);
    expect_half(set_flows[0], records[0]);
    expect_half(set_flows[0], records[0], 8'h10);
    // Replace in place, then fill the set and replace the oldest
    records[0].state_line.dir0.packets = 2;
    half_open(set_flows[0], records[0]);
    for (int index = 1; index < 4; index++) half_open(set_flows[index], records[index]);
    half_open(set_flows[0], records[0]);
    half_open(set_flows[4], records[4]);
    expect_fresh(set_flows[1], 8'h02);
    expect_half(set_flows[0], records[0]);
    expect_half(set_flows[4], records[4]);
    // Delete, and removal by an insert
    begin
      hd_ftab_wb_rsp_t rsp;
      write_back(WB_HALF_OPEN_DEL, set_flows[2], rsp, records[2], 1'b1);
    end
    expect_fresh(set_flows[2], 8'h02);
    flows[set_flows[3]].record.state_line.state = FLOW_ESTABLISHED;
    insert(set_flows[3], ok);
    expect_fresh(set_flows[3], 8'h02);
    expect_found(set_flows[3]);
    check_table();
  endtask

  // An answered handshake outlives a flood of unanswered SYNs in its set
  task automatic test_flood();
    hd_record_t answered;
    int         answered_flow;
    int         set_flows[12];
    answered_flow = new_flow(1'b1, -1, -1, -1, 32'h0000_0777);
    answered      = handshake_record(answered_flow, $urandom, $urandom);
    half_open(answered_flow, answered);
    for (int index = 0; index < 12; index++) begin
      hd_record_t syn;
      set_flows[index] = new_flow(1'b1, -1, -1, -1,
                                  32'h0000_0777 + (index + 1) * (1 << HALF_SET_BITS));
      syn = handshake_record(set_flows[index], $urandom, 32'd0);
      syn.state_line.state = FLOW_SYN_SENT;
      syn.state_line.dir1 = '0;
      half_open(set_flows[index], syn);
    end
    expect_half(answered_flow, answered);
    for (int index = 0; index < 9; index++) expect_fresh(set_flows[index], 8'h02);
    check_table();
  endtask

  task automatic test_reuse();
    bit ok;
    hd_ctx_dlv_t dlv;
    hd_record_t handshake;
    hd_record_t memory;
    hd_end_body_t end_body = '0;
    int flow = new_flow(1'b1);
    int lost = new_flow(1'b1);
    insert(flow, ok);
    insert(lost, ok);
    handshake = handshake_record(flow, 32'h1000_0000, 32'h2000_0000);
    handshake.key_line.created = 64'h7777;
    half_open(flow, handshake);
    // The completing ACK: half-open context in the old slot, reuse record
    request(flow, dlv, 8'h10, 32'h1000_0001, 32'h2000_0001);
    wait_cycles(200);
    if ((dlv.source != CTX_FROM_HALF_OPEN) || !dlv.slot_valid || (dlv.slot != flows[flow].slot)) begin
      fail($sformatf("reuse: source %s slot %0d/%0d", dlv.source.name(), dlv.slot_valid, dlv.slot));
    end
    if (events.size() >= 1) end_body = hd_end_body_t'(events[0].body);
    if ((events.size() < 1) || (events[0].hdr.kind != EVENT_FLOW_END) ||
        (events[0].hdr.reason != END_REUSE) ||
        (end_body.dir0.packets != flows[flow].record.state_line.dir0.packets)) begin
      fail("reuse: no flow-end record with the old counts");
    end
    memory = memory_record(flows[flow].slot);
    if (memory.key_line.created != 64'h7777) fail("reuse: key line not rewritten");
    flows[flow].record.key_line.created = 64'h7777;
    expect_fresh(flow, 8'h02);
    // A packet that does not complete it: old record wins, alert
    handshake = handshake_record(lost, 32'h3000_0000, 32'h4000_0000);
    half_open(lost, handshake);
    request(lost, dlv, 8'h10, 32'h3000_0005, 32'h4000_0001);
    wait_cycles(200);
    if ((dlv.source != CTX_FROM_HBM) || (dlv.record != flows[lost].record))
      fail("lost: HBM record lost");
    if ((events.size() != 2) || (events[1].hdr.kind != EVENT_ALERT) ||
        (events[1].hdr.reason != ALERT_HALF_OPEN_LOST)) begin
      fail("lost: no alert");
    end
    expect_fresh(lost, 8'h02);
    check_table();
  endtask

  task automatic test_reread();
    bit ok;
    hd_ctx_dlv_t dlv;
    int flow = new_flow(1'b1);
    int absent = new_flow(1'b1);
    insert(flow, ok);
    expect_found(flow, CTX_REREAD_FOUND);
    request(absent, dlv, 8'h10, 0, 0, 1'b1);
    if (dlv.source != CTX_REREAD_NONE || dlv.slot_valid) fail("reread of absent flow");
    // A SYN never reads the table
    begin
      longint reads = hbm.ctx_reads;
      expect_fresh(flow, 8'h02);
      if (hbm.ctx_reads != reads) fail("SYN read the table");
    end
  endtask

  task automatic slot_task_run(int source, logic [SLOT_W-1:0] slot, logic [31:0] flow_id,
                               logic [HANDLE_W-1:0] tag, output bit found,
                               output hd_lookup_t lookup);
    hd_slot_task_t request_value;
    request_value = '0;
    request_value.kind = TASK_EXPIRY;
    request_value.slot = slot;
    request_value.flow_id = flow_id;
    request_value.tag = tag;
    @(negedge clk);
    task_valid[source] = 1'b1;
    task_req[source]   = request_value;
    @(posedge clk);
    while (!task_ready[source]) @(posedge clk);
    @(negedge clk);
    task_valid[source] = 1'b0;
    forever begin
      @(posedge clk);
      if (control.valid && control.ready) begin
        found  = 1'b1;
        lookup = control.req;
        break;
      end
      if (ctl_done.valid) begin
        found = 1'b0;
        if (ctl_done.done.tag != tag || ctl_done.done.found) fail("ctl_done fields");
        break;
      end
    end
  endtask

  task automatic test_task();
    bit ok;
    bit found;
    hd_lookup_t lookup;
    hd_ctx_dlv_t dlv;
    int flow = new_flow(1'b1);
    insert(flow, ok);
    slot_task_run(0, flows[flow].slot, flows[flow].flow_id, 11'd33, found, lookup);
    if (!found || (lookup.key != flows[flow].key) || !lookup.slot_valid ||
        (lookup.slot != flows[flow].slot) || (lookup.handle != 11'd33) ||
        (lookup.bucket2[BBU-1:0] != flows[flow].bucket2) || (lookup.fp != flows[flow].fp) ||
        (lookup.kind != TASK_EXPIRY)) begin
      fail("task by slot: lookup wrong");
    end
    slot_task_run(1, flows[flow].slot, flows[flow].flow_id ^ 32'h1, 11'd34, found, lookup);
    if (found) fail("task with stale flow ID injected");
    remove(flow);
    slot_task_run(1, flows[flow].slot, flows[flow].flow_id, 11'd35, found, lookup);
    if (found) fail("task on deleted slot injected");
    insert(flow, ok);
    request(flow, dlv, 8'h10, 0, 0, 0, 1'b1);
    if (dlv.source != CTX_FROM_HBM || dlv.record != flows[flow].record) fail("slot request");
    task_burst();
  endtask

  // ---------------------------------------------------------------------------
  // Tasks in flight together
  // ---------------------------------------------------------------------------

  // Both sources offer tasks back to back, so several key line reads are out
  // at once and every outcome must come back under its own tag.
  localparam int BURST_TASKS = 16;

  task automatic task_issue(int source, hd_slot_task_t requests[$]);
    foreach (requests[position]) begin
      @(negedge clk);
      task_valid[source] = 1'b1;
      task_req[source]   = requests[position];
      @(posedge clk);
      while (!task_ready[source]) @(posedge clk);
    end
    @(negedge clk);
    task_valid[source] = 1'b0;
  endtask

  task automatic task_burst();
    bit ok;
    int task_flow[int];
    bit task_stale[int];
    int found_count[int];
    int refused_count[int];
    hd_lookup_t found_lookup[int];
    hd_slot_task_t requests[2][$];
    int start_flow = flows.size();
    int seen = 0;

    for (int index = 0; index < BURST_TASKS; index++) begin
      int flow = new_flow(1'b1);
      insert(flow, ok);
      if (!ok) fail("task burst: insert refused");
    end

    for (int index = 0; index < BURST_TASKS; index++) begin
      hd_slot_task_t request_value;
      int flow = start_flow + index;
      int tag = 64 + index;
      request_value         = '0;
      request_value.kind    = TASK_EXPIRY;
      request_value.slot    = flows[flow].slot;
      request_value.flow_id = flows[flow].flow_id ^ ((index % 5 == 4) ? 32'h100 : 32'h0);
      request_value.tag     = HANDLE_W'(tag);
      task_flow[tag]        = flow;
      task_stale[tag]       = (index % 5 == 4);
      requests[index%2].push_back(request_value);
    end

    fork
      task_issue(0, requests[0]);
      task_issue(1, requests[1]);
      begin
        repeat (4000) begin
          @(posedge clk);
          if (control.valid && control.ready) begin
            found_count[int'(control.req.handle)]++;
            found_lookup[int'(control.req.handle)] = control.req;
            seen++;
          end
          if (ctl_done.valid) begin
            refused_count[int'(ctl_done.done.tag)]++;
            seen++;
          end
          if (seen >= BURST_TASKS) break;
        end
      end
    join

    if (seen != BURST_TASKS) begin
      fail($sformatf("task burst: %0d outcomes for %0d tasks", seen, BURST_TASKS));
    end
    foreach (task_flow[tag]) begin
      int flow = task_flow[tag];
      int found_seen = found_count.exists(tag) ? found_count[tag] : 0;
      int refused_seen = refused_count.exists(tag) ? refused_count[tag] : 0;
      if ((found_seen != int'(!task_stale[tag])) || (refused_seen != int'(task_stale[tag]))) begin
        fail($sformatf(
             "task burst: tag %0d found %0d times and refused %0d times",
             tag,
             found_seen,
             refused_seen
             ));
      end else if (!task_stale[tag] && ((found_lookup[tag].key != flows[flow].key) ||
                   (found_lookup[tag].slot != flows[flow].slot) ||
                   (found_lookup[tag].flow_id != flows[flow].flow_id))) begin
        fail($sformatf("task burst: tag %0d carries the wrong flow", tag));
      end
    end
  endtask

  task automatic test_clear();
    bit ok;
    int flow;
    longint reads;
    for (int index = 0; index < 8; index++) begin
      flow = new_flow(1'b1);
      insert(flow, ok);
    end
    half_open(0, handshake_record(0, 1, 2));
    table_clear();
    for (int index = 0; index < 8; index++) flows[index].in_table = 1'b0;
    reads = hbm.ctx_reads;
    for (int index = 0; index < 8; index++) expect_fresh(index);
    expect_fresh(0, 8'h02);
    if (hbm.ctx_reads != reads) fail("lookups read the table after a clear");
  endtask

  // ---------------------------------------------------------------------------
  // Clear with work in progress
  // ---------------------------------------------------------------------------

  localparam int CLEAR_BOUND = 20_000;

  hd_ctl_done_t dones[$];

  always @(posedge clk) begin
    if (rst_n && ctl_done.valid) begin
      dones.push_back(ctl_done.done);
    end
  end

  task automatic clear_bounded(string phase);
    int waited = 0;
    @(negedge clk);
    clear_start = 1'b1;
    @(negedge clk);
    clear_start = 1'b0;
    while (clear_busy && waited < CLEAR_BOUND) begin
      @(negedge clk);
      waited++;
    end
    if (clear_busy) begin
      fail($sformatf("%s: the clear is still busy after %0d cycles", phase, CLEAR_BOUND));
      $display("RESULT: FAIL ftab_%s%s %0d errors", TEST, SUFFIX, errors);
      $finish;
    end
    note_slot_flow.delete();
  endtask

  // A lookup taken into the lookup unit's input slice in the cycle of the
  // clear waits there until the clear ends, and is then delivered
  task automatic test_clearslice();
    bit ok;
    hd_ctx_req_t req;
    int flow = new_flow(1'b1);
    insert(flow, ok);
    req = '0;
    req.engine = ENGINE_W'(2);
    req.cell_index = CELL_W'(5);
    req.key = flows[flow].key;
    req.flow_id = flows[flow].flow_id;
    req.bucket1 = full_bucket(flows[flow].bucket1);
    req.bucket2 = full_bucket(flows[flow].bucket2);
    req.fp = flows[flow].fp;
    req.is_tcp = 1'b1;
    req.tcp_flags = 8'h10;
    req.timestamp = 64'h1234_0000;
    delivered.delete({req.engine, req.cell_index});
    @(negedge clk);
    ctx_req.valid = 1'b1;
    ctx_req.req   = req;
    clear_start   = 1'b1;
    @(posedge clk);
    if (!ctx_req.ready) fail("clear slice: the lookup was not taken with the clear");
    @(negedge clk);
    ctx_req.valid = 1'b0;
    clear_start   = 1'b0;
    clear_bounded("clear slice");
    wait_cycles(2000);
    if (!delivered.exists({req.engine, req.cell_index})) begin
      fail("clear slice: the lookup held over the clear was never delivered");
    end
    flows[flow].in_table = 1'b0;
    expect_fresh(new_flow(1'b0));
  endtask

  // The context manager takes no control lookup (CTRL.PAUSE). One task's
  // lookup is on offer when the clear starts, two more wait behind it, and a
  // fourth still reads its key line. The clear ends, the offered lookup
  // stays on offer, and the fourth task is refused. Once the port takes the
  // offered lookup, the two behind it are refused and never offered.
  task automatic test_clearpaused();
    bit ok;
    int flow[4];
    hd_slot_task_t request_value;
    hd_lookup_t offered;
    int waited;
    for (int index = 0; index < 4; index++) begin
      flow[index] = new_flow(1'b1);
      insert(flow[index], ok);
      if (!ok) fail("clear paused: insert refused");
    end
    control.ready = 1'b0;
    dones.delete();
    for (int index = 0; index < 4; index++) begin
      request_value         = '0;
      request_value.kind    = TASK_EXPIRY;
      request_value.slot    = flows[flow[index]].slot;
      request_value.flow_id = flows[flow[index]].flow_id;
      request_value.tag     = HANDLE_W'(40 + index);
      @(negedge clk);
      task_valid[0] = 1'b1;
      task_req[0]   = request_value;
      @(posedge clk);
      while (!task_ready[0]) @(posedge clk);
      @(negedge clk);
      task_valid[0] = 1'b0;
      if (index < 3) wait_cycles(300);
    end
    if (!control.valid || control.req.handle != HANDLE_W'(40)) begin
      fail("clear paused: the first task's lookup is not on offer");
    end
    offered = control.req;
    clear_bounded("clear paused");
    wait_cycles(300);
    if (!control.valid || control.req != offered) begin
      fail("clear paused: the offered lookup was withdrawn or changed");
    end
    if (dones.size() != 1 || dones[0].found || dones[0].tag != HANDLE_W'(43)) begin
      fail($sformatf("clear paused: %0d refusals while the lookup is on offer, expected tag 43",
                     dones.size()));
    end
    @(negedge clk);
    control.ready = 1'b1;
    waited = 0;
    while (!(control.valid && control.ready) && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 100 || control.req.handle != HANDLE_W'(40)) begin
      fail("clear paused: the offered lookup was never taken");
    end
    @(negedge clk);
    for (int cycle = 0; cycle < 300; cycle++) begin
      @(posedge clk);
      if (control.valid) fail("clear paused: a dropped task's lookup came out after the clear");
    end
    @(negedge clk);
    if (dones.size() != 3) begin
      fail($sformatf("clear paused: %0d refusals, expected 3", dones.size()));
    end
    foreach (dones[index]) begin
      if (dones[index].found || !(int'(dones[index].tag) inside {[41 : 43]})) begin
        fail($sformatf("clear paused: refusal of tag %0d found %0d", dones[index].tag,
                       dones[index].found));
      end
    end
    for (int index = 0; index < 4; index++) flows[flow[index]].in_table = 1'b0;
    expect_fresh(new_flow(1'b0));
  endtask

  // ---------------------------------------------------------------------------
  // Failed record reads
  // ---------------------------------------------------------------------------

  // A read that fails once reads the candidates again and delivers the flow
  // untracked with its slot, so the write-back can delete the record. A line
  // that keeps failing gives untracked contexts without a slot, never the
  // record.
  task automatic test_readfail();
    bit ok;
    hd_ctx_dlv_t dlv;
    hd_ftab_wb_rsp_t rsp;
    longint reads;
    longint line;
    int flow[4];
    for (int index = 0; index < 4; index++) begin
      flow[index] = new_flow(1'b1);
      insert(flow[index], ok);
      if (!ok) fail("read fail: insert refused");
    end

    // Both lines of the record fail once
    line = TABLE_LINE_BASE + 2 * longint'(flows[flow[0]].slot);
    hbm.fail_reads[line]   = 1;
    hbm.fail_reads[line+1] = 1;
    reads = hbm.ctx_reads;
    request(flow[0], dlv);
    if (dlv.source != CTX_UNTRACKED || !dlv.slot_valid || dlv.slot != flows[flow[0]].slot) begin
      fail($sformatf("read fail: source %s slot %0d/%0d after one failed read, expected CTX_UNTRACKED %0d",
                     dlv.source.name(), dlv.slot_valid, dlv.slot,
                     flows[flow[0]].slot));
    end
    if (dlv.record.state_line.state != FLOW_UNTRACKED || !dlv.record.state_line.flags.untracked ||
        dlv.record.key_line != flows[flow[0]].record.key_line ||
        dlv.record.state_line.dir0 != flows[flow[0]].record.state_line.dir0 ||
        dlv.record.state_line.dir1 != flows[flow[0]].record.state_line.dir1) begin
      fail("read fail: the record read on the second pass is not delivered, marked untracked");
    end
    $display("read fail: %0d context reads for the lookup", hbm.ctx_reads - reads);

    // The write-back deletes the record, and the next lookup finds none
    write_back(WB_DELETE, flow[0], rsp);
    flows[flow[0]].in_table = 1'b0;
    expect_fresh(flow[0]);

    // The state line fails once, which fails its whole read: the second pass
    // finds the key line, and the state line read after it succeeds
    line = TABLE_LINE_BASE + 2 * longint'(flows[flow[1]].slot);
    hbm.fail_reads[line+1] = 1;
    request(flow[1], dlv);
    if (dlv.source != CTX_UNTRACKED || !dlv.slot_valid || dlv.slot != flows[flow[1]].slot) begin
      fail("read fail: a failed state line is not untracked with its slot");
    end
    if (dlv.record.state_line.dir0 != flows[flow[1]].record.state_line.dir0 ||
        dlv.record.state_line.dir1 != flows[flow[1]].record.state_line.dir1) begin
      fail("read fail: the state line read after the second pass is not delivered");
    end

    // A poisoned state line under a readable key line: the key line shows
    // the slot, the context starts afresh and untracked, and the record is
    // deleted at its write-back
    line = TABLE_LINE_BASE + 2 * longint'(flows[flow[3]].slot);
    hbm.poisoned[line+1] = 1'b1;
    reads = hbm.ctx_reads;
    request(flow[3], dlv);
    if (dlv.source != CTX_UNTRACKED || !dlv.slot_valid || dlv.slot != flows[flow[3]].slot) begin
      fail($sformatf("read fail: poisoned state line gives %s slot %0d/%0d, expected CTX_UNTRACKED %0d",
                     dlv.source.name(), dlv.slot_valid, dlv.slot,
                     flows[flow[3]].slot));
    end
    if (dlv.record.state_line.state != FLOW_UNTRACKED || !dlv.record.state_line.flags.untracked ||
        dlv.record.state_line.dir0.packets != 0 || dlv.record.state_line.dir1.packets != 0) begin
      fail("read fail: the context of an unreadable state line is not fresh and untracked");
    end
    $display("read fail: %0d context reads for the lookup of a poisoned state line",
             hbm.ctx_reads - reads);
    write_back(WB_DELETE, flow[3], rsp);
    flows[flow[3]].in_table = 1'b0;
    hbm.poisoned.delete(line + 1);
    expect_fresh(flow[3]);

    // A poisoned record never comes back as found
    line = TABLE_LINE_BASE + 2 * longint'(flows[flow[2]].slot);
    hbm.poisoned[line]   = 1'b1;
    hbm.poisoned[line+1] = 1'b1;
    for (int pass = 0; pass < 3; pass++) begin
      request(flow[2], dlv);
      if (dlv.source != CTX_UNTRACKED || dlv.slot_valid) begin
        fail($sformatf("read fail: poisoned record delivered as %s", dlv.source.name()));
      end
    end
    hbm.poisoned.delete(line);
    hbm.poisoned.delete(line + 1);
  endtask

  // An insert of a flow whose record is already in the table, as after a
  // retried or refused insert, with the record's key line unreadable
  task automatic own_insert_failing(int index, int fail_count, bit poison, output bit ok,
                                    output hd_ftab_wb_rsp_t rsp);
    longint line = TABLE_LINE_BASE + 2 * longint'(flows[index].slot);
    if (poison) hbm.poisoned[line] = 1'b1;
    else hbm.fail_reads[line] = fail_count;
    flows[index].in_table = 1'b0;
    write_back(WB_INSERT, index, rsp);
    flows[index].in_table = 1'b1;
    hbm.poisoned.delete(line);
    hbm.fail_reads.delete(line);
    ok = rsp.slot_valid && !rsp.table_full;
  endtask

  task automatic test_ownfail();
    bit ok;
    hd_ftab_wb_rsp_t rsp;
    int flow;
    int alone;
    int crowded[4];
    logic [SLOT_W-1:0] slot;

    // One failed read of the own key line: read again, and the insert keeps
    // its own slot
    alone = new_flow(1'b0);
    insert(alone, ok);
    if (!ok) fail("own fail: insert refused");
    slot = flows[alone].slot;
    own_insert_failing(alone, 1, 1'b0, ok, rsp);
    if (!ok || rsp.slot != slot) begin
      fail($sformatf("own fail: insert after one failed key-line read gives slot %0d/%0d full %0d, expected %0d",
                     rsp.slot_valid, rsp.slot, rsp.table_full, slot));
    end
    check_table();

    // A poisoned own key line: the insert ends as full and leaves one record
    events.delete();
    own_insert_failing(alone, 0, 1'b1, ok, rsp);
    wait_cycles(20);
    if (ok || !rsp.table_full) begin
      fail($sformatf("own fail: insert beside a poisoned own key line gives slot %0d/%0d",
                     rsp.slot_valid, rsp.slot));
    end
    if ((events.size() != 1) || (events[0].hdr.kind != EVENT_TABLE_FULL)) begin
      fail("own fail: no table-full event for a poisoned own key line");
    end
    check_table();

    // No free candidate, but room one move away: the mover reads the own key
    // line, and a failed read ends the insert as full
    crowded[0] = new_flow(1'b0, 300, 301, 9);
    crowded[1] = new_flow(1'b0, 300, 310, 7);
    crowded[2] = new_flow(1'b0, 301, 311, 7);
    crowded[3] = new_flow(1'b0, 301, 312, 7);
    for (int index = 0; index < 4; index++) begin
      insert(crowded[index], ok);
      if (!ok) fail("own fail: filling insert refused");
    end
    flow = crowded[0];
    events.delete();
    own_insert_failing(flow, 1, 1'b0, ok, rsp);
    wait_cycles(20);
    if (ok || !rsp.table_full) begin
      fail($sformatf("own fail: relocating insert after a failed key-line read gives slot %0d/%0d",
                     rsp.slot_valid, rsp.slot));
    end
    if ((events.size() != 1) || (events[0].hdr.kind != EVENT_TABLE_FULL)) begin
      fail("own fail: no table-full event for a relocating insert");
    end
    check_table();
    for (int index = 0; index < 4; index++) begin
      expect_found(crowded[index]);
    end
    expect_found(alone);
  endtask

  // Fill to load 0.5, then count reads per lookup
  task automatic test_fill();
    bit ok;
    int failures = 0;
    int target = 1 << BBU;
    int present;
    longint reads;
    real present_reads, absent_reads;
    int last_inserts = 0;
    int last_moving = 0;
    for (int index = 0; index < target; index++) begin
      int moves_before = moves_seen;
      void'(new_flow(1'b0));
      insert(index, ok);
      if (!ok) failures++;
      // Share of inserts that move a flow in the last eighth before load 0.5
      if (index >= target - target / 8) begin
        last_inserts++;
        if (moves_seen != moves_before) last_moving++;
      end
    end
    check_table();
    present = 0;
    reads   = hbm.ctx_reads;
    for (int index = 0; index < target; index++) begin
      if (flows[index].in_table) begin
        expect_found(index);
        present++;
      end
    end
    present_reads = real'(hbm.ctx_reads - reads) / real'(present);
    reads = hbm.ctx_reads;
    for (int index = 0; index < 512; index++) begin
      void'(new_flow(1'b0));
      expect_fresh(target + index);
    end
    absent_reads = real'(hbm.ctx_reads - reads) / 512.0;
    $display("FILL: %0d buckets, %0d inserts at load 0.5, %0d refused (%0.3f%%)", 1 << BBU, target,
             failures, 100.0 * real'(failures) / real'(target));
    $display("FILL: reads per lookup %0.3f for present keys, %0.3f for absent keys", present_reads,
             absent_reads);
    $display("FILL: %0d of the last %0d inserts before load 0.5 moved a flow (%0.1f%%)", last_moving,
             last_inserts, 100.0 * real'(last_moving) / real'(last_inserts));
    if (present_reads < 1.0) fail("present keys read less than once");
  endtask


  // ---------------------------------------------------------------------------
  // Lookup rate with reordered 150 to 400 ns reads
  // ---------------------------------------------------------------------------

  // At 425 MHz: 148.8 Mpps is 0.350 lookups per cycle, 150 ns is 64 cycles
  // and 400 ns is 170 cycles
  localparam int PACKET_RATE_NUM = 1488;
  localparam int PACKET_RATE_DEN = 4250;
  localparam int LATENCY_150NS = 64;
  localparam int LATENCY_400NS = 170;

  bit             rate_running = 1'b0;
  int             rate_expect       [int];
  longint         rate_accepted = 0;
  longint         rate_delivered = 0;
  longint         rate_stalls = 0;
  longint         rate_reads_out = 0;
  longint         rate_reads_peak = 0;
  longint         rate_lookups_peak = 0;
  longint         rate_last_delivery = 0;
  longint         rate_first_accept = 0;
  longint         rate_last_accept = 0;

  // Variables of an always block are static, so they are assigned, not
  // initialized
  always @(posedge clk) begin : rate_monitor
    longint reads_out;
    int     cell_number;
    int     flow;
    if (rst_n && rate_running) begin
      reads_out = rate_reads_out;
      if (ctx_req.valid && ctx_req.ready) begin
        if (rate_first_accept == 0) rate_first_accept = hbm.cycle;
        rate_last_accept = hbm.cycle;
        rate_accepted++;
      end
      if (ctx_req.valid && !ctx_req.ready) rate_stalls++;
      if (mem_ctx.req_valid && mem_ctx.req_ready) reads_out++;
      if (mem_ctx.rsp_valid && mem_ctx.rsp_ready && mem_ctx.rsp.last) reads_out--;
      rate_reads_out = reads_out;
      if (reads_out > rate_reads_peak) rate_reads_peak = reads_out;
      if (rate_accepted - rate_delivered > rate_lookups_peak) begin
        rate_lookups_peak = rate_accepted - rate_delivered;
      end
      if (ctx_dlv.valid) begin
        cell_number = {ctx_dlv.dlv.engine, ctx_dlv.dlv.cell_index};
        rate_delivered++;
        rate_last_delivery = hbm.cycle;
        if (!rate_expect.exists(cell_number)) begin
          fail("rate: delivery for a cell with no request");
        end else begin
          flow = rate_expect[cell_number];
          rate_expect.delete(cell_number);
          if (flows[flow].in_table) begin
            if ((ctx_dlv.dlv.source != CTX_FROM_HBM) || !ctx_dlv.dlv.slot_valid ||
                (ctx_dlv.dlv.slot != flows[flow].slot) ||
                (without_timer(ctx_dlv.dlv.record) != flows[flow].record)) begin
              fail($sformatf("rate: flow %0d delivered wrong (%s)", flow,
                             ctx_dlv.dlv.source.name()));
            end
          end else if ((ctx_dlv.dlv.source != CTX_FRESH) ||
                       (ctx_dlv.dlv.record.key_line.key != flows[flow].key)) begin
            fail($sformatf("rate: absent flow %0d delivered %s", flow,
                           ctx_dlv.dlv.source.name()));
          end
        end
      end
    end
  end

  // Offers count lookups of the given flows at rate_num / rate_den per cycle.
  // An offer that can't be taken waits, and the wait is an ingress stall.
  task automatic stream(int first, int flow_count, int count, int rate_num, int rate_den,
                        output real rate, output real accept_rate, output longint stalls);
    int     issued = 0;
    int     backlog = 0;
    int     credit = 0;
    int     cell_number = 0;
    longint start;
    longint accepted_before = rate_accepted;
    longint delivered_before = rate_delivered;
    longint stalls_before = rate_stalls;
    start = hbm.cycle;
    rate_first_accept = 0;
    while ((rate_accepted - accepted_before) < count) begin
      @(negedge clk);
      credit += rate_num;
      if (credit >= rate_den) begin
        credit -= rate_den;
        backlog++;
      end
      if (ctx_req.valid && ((rate_accepted - accepted_before) == issued)) begin
        ctx_req.valid = 1'b0;
      end
      if (!ctx_req.valid && (backlog > 0) && (issued < count)) begin
        hd_ctx_req_t req;
        int flow = first + $urandom_range(flow_count - 1);
        req = '0;
        req.engine = ENGINE_W'(cell_number / CELLS);
        req.cell_index = CELL_W'(cell_number % CELLS);
        cell_number = (cell_number + 1) % (ENGINES * CELLS);
        req.key = flows[flow].key;
        req.flow_id = flows[flow].flow_id;
        req.bucket1 = full_bucket(flows[flow].bucket1);
        req.bucket2 = full_bucket(flows[flow].bucket2);
        req.fp = flows[flow].fp;
        req.tcp_flags = 8'h10;
        req.timestamp = 64'(hbm.cycle);
        rate_expect[{req.engine, req.cell_index}] = flow;
        ctx_req.valid = 1'b1;
        ctx_req.req = req;
        issued++;
        backlog--;
      end
    end
    @(negedge clk);
    ctx_req.valid = 1'b0;
    while ((rate_delivered - delivered_before) < count) @(posedge clk);
    rate = real'(count) / real'(rate_last_delivery - start);
    accept_rate = real'(count - 1) / real'(rate_last_accept - rate_first_accept);
    stalls = rate_stalls - stalls_before;
  endtask

  task automatic test_rate();
    bit     ok;
    int     present = 256;
    int     absent = 512;
    real    rate;
    real    accept_rate;
    longint stalls;
    longint reads;
    real    reads_per_lookup;
    for (int index = 0; index < present; index++) begin
      void'(new_flow(1'b0));
      insert(index, ok);
      if (!ok) fail("rate: insert refused");
    end
    for (int index = 0; index < absent; index++) begin
      void'(new_flow(1'b0));
    end
    hbm.latency_min = LATENCY_150NS;
    hbm.latency_max = LATENCY_400NS;
    hbm.ready_percent = 100;
    rate_running = 1'b1;

    // Use case 1: every packet a miss of a present flow at 148.8 Mpps
    reads = hbm.ctx_reads;
    stream(0, present, 4000, PACKET_RATE_NUM, PACKET_RATE_DEN, rate, accept_rate, stalls);
    reads_per_lookup = real'(hbm.ctx_reads - reads) / 4000.0;
    $display("RATE: present keys at 148.8 Mpps: %0.3f lookups per cycle, %0d stall cycles",
             rate, stalls);
    $display("RATE: %0.3f reads per lookup, peak %0d reads and %0d lookups out",
             reads_per_lookup, rate_reads_peak, rate_lookups_peak);
    if (stalls != 0) fail($sformatf("rate: %0d ingress stall cycles at 148.8 Mpps", stalls));
    if (rate_reads_peak > CTX_TAGS) fail("rate: more context reads out than tags");

    // Lookup capacity: one every two cycles for keys not in the table
    rate_reads_peak = 0;
    rate_lookups_peak = 0;
    stream(present, absent, 4000, 1, 2, rate, accept_rate, stalls);
    $display("RATE: absent keys at one per two cycles: %0.3f taken per cycle, %0d stall cycles",
             accept_rate, stalls);
    if ((accept_rate < 0.499) || (stalls != 0)) begin
      fail($sformatf("rate: %0.3f lookups taken per cycle for absent keys", accept_rate));
    end

    // Present keys offered at one per two cycles, measured only: each takes
    // two response lines, and the read port returns one line per cycle
    rate_reads_peak = 0;
    rate_lookups_peak = 0;
    stream(0, present, 4000, 1, 2, rate, accept_rate, stalls);
    $display("RATE: present keys at one per two cycles: %0.3f taken per cycle", accept_rate);
    $display("RATE: peak %0d reads and %0d lookups out", rate_reads_peak, rate_lookups_peak);
    rate_running = 1'b0;
    check_table();
  endtask

  // ---------------------------------------------------------------------------
  // Relocation beside a lookup stream
  // ---------------------------------------------------------------------------

  // A relocation waits only for lookups that read its victim's bucket. The
  // stream here reads buckets 880 and up, and the move is in buckets 800 to
  // 805, so the insert must finish while the stream is still running.
  localparam int STREAM_BUCKET = 880;
  localparam int MOVE_BUCKET = 800;

  task automatic reloc_beside_lookups();
    bit     ok;
    bit     stream_done = 1'b0;
    int     first_absent;
    int     flow;
    longint insert_start;
    longint insert_cycles = 0;
    real    rate;
    real    accept_rate;
    longint stalls;

    // Two full buckets, each flow with a free alternate
    for (int bucket = 0; bucket < 2; bucket++) begin
      for (int way = 0; way < 2; way++) begin
        flow = new_flow(1'b0, MOVE_BUCKET + bucket, MOVE_BUCKET + 2 + 2 * bucket + way);
        insert(flow, ok);
        if (!ok || (flows[flow].slot[BBU:1] != BBU'(MOVE_BUCKET + bucket))) begin
          fail("stream relocation: flow not in its home bucket");
        end
      end
    end
    flow = new_flow(1'b0, MOVE_BUCKET, MOVE_BUCKET + 1);

    first_absent = flows.size();
    for (int index = 0; index < 64; index++) begin
      void'(new_flow(1'b0, STREAM_BUCKET + index, STREAM_BUCKET + 64 + index));
    end

    rate_running = 1'b1;
    fork
      begin
        stream(first_absent, 64, 3000, 1, 2, rate, accept_rate, stalls);
        stream_done = 1'b1;
      end
      begin
        wait_cycles(200);
        insert_start = hbm.cycle;
        insert(flow, ok);
        insert_cycles = hbm.cycle - insert_start;
        if (!ok) fail("stream relocation: insert refused");
        if (stream_done) begin
          fail($sformatf(
               "stream relocation: insert held %0d cycles until the stream ended", insert_cycles));
        end
      end
    join
    rate_running = 1'b0;
    $display("RELOC: insert with one move beside a lookup stream took %0d cycles", insert_cycles);

    check_table();
    for (int index = 0; index < first_absent; index++) begin
      if (flows[index].in_table) expect_found(index);
    end
  endtask


  // Two inserts offered back to back. The first needs three moves in a tree
  // of full buckets, and every victim of the second has its other bucket
  // among the first insert's buckets. The second mover must wait for the
  // first chain and then place its insert four moves deep.
  localparam int HELD_TREE = 2000;
  localparam int HELD_BUCKET = 2100;

  task automatic reloc_behind_mover();
    bit ok;
    int flow;
    int first;
    int tree_top1;
    int tree_top2;
    int moves_before;
    int placed[$];

    build_tree(3, tree_top1, tree_top2, HELD_TREE);
    for (int position = 0; position < 2; position++) begin
      for (int way = 0; way < 2; way++) begin
        flow = new_flow(1'b0, HELD_BUCKET + position, tree_top1);
        insert(flow, ok);
        if (!ok || (flows[flow].slot[BBU:1] != BBU'(HELD_BUCKET + position))) begin
          fail("held relocation: flow not in its home bucket");
        end
        placed.push_back(flow);
      end
    end

    // The testbench's own cell names the last flow inserted, so a flow far
    // away takes it
    flow = new_flow(1'b0, HELD_BUCKET + 10, HELD_BUCKET + 11);
    insert(flow, ok);

    first = flows.size();
    void'(new_flow(1'b0, tree_top1, tree_top2));
    void'(new_flow(1'b0, HELD_BUCKET, HELD_BUCKET + 1));
    clear_counts();
    moves_before = moves_seen;
    wb_streaming = 1'b1;
    stream_inserts(first, 2);
    wb_streaming = 1'b0;
    $display("RELOC: insert behind another mover's chain: %0d moves, %0d refused, %0d table full",
             moves_seen - moves_before, wb_refused, full_pulses);
    check_refusals("held relocation", 2);
    if (wb_refused != 0) fail("held relocation: an insert found no place");
    check_table();
    for (int index = 0; index < flows.size(); index++) begin
      if (flows[index].in_table) expect_found(index);
    end
  endtask


  // ---------------------------------------------------------------------------
  // Lookups past a locked bucket
  // ---------------------------------------------------------------------------

  // An insert into two full buckets holds them in a mover for a victim read
  // and two move writes. Five handshake lookups of a flow in one of those
  // buckets wait for the lock, four of them aside and the fifth in the input
  // slice. A lookup of other buckets offered after the first starts at once
  // and is answered within PASS_BOUND cycles. Handshake lookups read no
  // record, so their answers leave in the order they start, and the fifth
  // takes the first place freed while three older lookups of its bucket are
  // still aside.
  localparam int PASS_BUCKET = 300;
  localparam int PASS_BOUND = 40;
  localparam int PASS_HELD = 5;

  longint delivered_cycle[int];

  always @(posedge clk) begin
    if (rst_n && ctx_dlv.valid) begin
      delivered_cycle[{ctx_dlv.dlv.engine, ctx_dlv.dlv.cell_index}] = hbm.cycle;
    end
  end

  task automatic offer(int index, logic [7:0] flags, output int cell_number, output longint taken);
    hd_ctx_req_t req;
    cell_number = next_cell;
    next_cell = (next_cell + 1) % (ENGINES * CELLS);
    req = '0;
    req.engine = ENGINE_W'(cell_number / CELLS);
    req.cell_index = CELL_W'(cell_number % CELLS);
    req.key = flows[index].key;
    req.flow_id = flows[index].flow_id;
    req.bucket1 = full_bucket(flows[index].bucket1);
    req.bucket2 = full_bucket(flows[index].bucket2);
    req.fp = flows[index].fp;
    req.is_tcp = flows[index].key.protocol == PROTO_TCP;
    req.tcp_flags = flags;
    req.timestamp = 64'h1234_0000 + 64'(index);
    delivered.delete(cell_number);
    delivered_cycle.delete(cell_number);
    @(negedge clk);
    ctx_req.valid = 1'b1;
    ctx_req.req   = req;
    @(posedge clk);
    while (!ctx_req.ready) @(posedge clk);
    taken = hbm.cycle;
    @(negedge clk);
    ctx_req.valid = 1'b0;
  endtask

  // Two movers: a one-move insert holds buckets 600 and 601, and a four-move
  // insert the top of a tree of full buckets. A lookup of bucket 600 goes
  // aside first and a lookup of the tree's top second. Once the short move
  // ends and the first lookup has been answered, a second lookup of the
  // tree's flow takes the freed first place, below the older one, and must
  // still start after it.
  localparam int ORDER_TREE = 500;
  localparam int ORDER_BUCKET = 600;

  task automatic pass_locked_order();
    bit     ok;
    int     first;
    int     top1;
    int     top2;
    int     short_flow;
    int     long_flow;
    int     short_lookup;
    int     tree_lookup;
    int     cells[3];
    longint taken[3];

    build_tree(4, top1, top2, ORDER_TREE);
    for (int way = 0; way < 2; way++) begin
      for (int bucket = 0; bucket < 2; bucket++) begin
        int flow = new_flow(1'b0, ORDER_BUCKET + bucket, ORDER_BUCKET + 2 + 2 * bucket + way);
        insert(flow, ok);
        if (!ok || (flows[flow].slot[BBU:1] != BBU'(ORDER_BUCKET + bucket))) begin
          fail("pass locked order: flow not in its home bucket");
        end
      end
    end
    first = flows.size();
    short_flow = new_flow(1'b0, ORDER_BUCKET, ORDER_BUCKET + 1);
    long_flow = new_flow(1'b0, top1, top2);
    short_lookup = new_flow(1'b1, ORDER_BUCKET, ORDER_BUCKET + 50);
    tree_lookup = new_flow(1'b1, top1, ORDER_BUCKET + 60);

    wb_streaming = 1'b1;
    fork
      stream_inserts(first, 2);
      begin
        @(posedge clk);
        while (wb_accepts == 0 || !(wb.req_valid && wb.req_ready)) @(posedge clk);
        wait_cycles(30);
        offer(short_lookup, 8'h02, cells[0], taken[0]);
        offer(tree_lookup, 8'h02, cells[1], taken[1]);
        while (!flows[short_flow].in_table) @(posedge clk);
        while (!delivered_cycle.exists(cells[0])) @(posedge clk);
        offer(tree_lookup, 8'h02, cells[2], taken[2]);
        foreach (cells[n]) begin
          while (!delivered_cycle.exists(cells[n])) @(posedge clk);
        end
      end
    join
    wb_streaming = 1'b0;
    $display("PASS LOCKED: order lookups taken at %0d, %0d and %0d, answered at %0d, %0d and %0d",
             taken[0], taken[1], taken[2], delivered_cycle[cells[0]], delivered_cycle[cells[1]],
             delivered_cycle[cells[2]]);
    if (!flows[long_flow].in_table) fail("pass locked order: insert with four moves refused");
    if (delivered_cycle[cells[1]] <= taken[2]) begin
      fail("pass locked order: the tree's lock ended before the second lookup of its flow");
    end
    if (delivered_cycle[cells[2]] <= delivered_cycle[cells[1]]) begin
      fail("pass locked order: the second lookup of a flow was answered before the first");
    end
  endtask

  task automatic test_passlocked();
    bit     ok;
    int     insert_flow;
    int     held_flow;
    int     other_flow;
    int     other_cell;
    int     held_cells[PASS_HELD];
    longint other_taken;
    longint held_taken[PASS_HELD];
    longint other_waited;
    longint insert_taken = 0;

    hbm.latency_min = LATENCY_150NS;
    hbm.latency_max = LATENCY_400NS;
    for (int bucket = 0; bucket < 2; bucket++) begin
      for (int way = 0; way < 2; way++) begin
        int flow = new_flow(1'b0, PASS_BUCKET + bucket, PASS_BUCKET + 2 + 2 * bucket + way,
                            1 + 2 * bucket + way);
        insert(flow, ok);
        if (!ok || (flows[flow].slot[BBU:1] != BBU'(PASS_BUCKET + bucket))) begin
          fail("pass locked: flow not in its home bucket");
        end
      end
    end
    insert_flow = new_flow(1'b0, PASS_BUCKET, PASS_BUCKET + 1, 5);
    held_flow   = new_flow(1'b1, PASS_BUCKET, PASS_BUCKET + 10, 6);
    other_flow  = new_flow(1'b0, PASS_BUCKET + 20, PASS_BUCKET + 21, 7);

    fork
      begin
        insert(insert_flow, ok);
        if (!ok) fail("pass locked: insert with one move refused");
      end
      begin
        @(posedge clk);
        while (!(wb.req_valid && wb.req_ready)) @(posedge clk);
        insert_taken = hbm.cycle;
        wait_cycles(30);
        offer(held_flow, 8'h02, held_cells[0], held_taken[0]);
        offer(other_flow, 8'h10, other_cell, other_taken);
        for (int n = 1; n < PASS_HELD; n++) offer(held_flow, 8'h02, held_cells[n], held_taken[n]);
        while (!delivered_cycle.exists(other_cell)) @(posedge clk);
        foreach (held_cells[n]) begin
          while (!delivered_cycle.exists(held_cells[n])) @(posedge clk);
        end
      end
    join
    other_waited = delivered_cycle[other_cell] - other_taken;
    $display("PASS LOCKED: offered %0d cycles after the insert; other buckets answered after %0d cycles, the held flow after %0d",
             held_taken[0] - insert_taken, other_waited,
             delivered_cycle[held_cells[0]] - held_taken[0]);

    if (delivered[other_cell].source != CTX_FRESH) begin
      fail($sformatf("pass locked: lookup of other buckets delivered %s",
                     delivered[other_cell].source.name()));
    end
    if (other_waited > longint'(PASS_BOUND)) begin
      fail($sformatf("pass locked: the lookup behind a locked one waited %0d cycles, more than %0d",
                     other_waited, PASS_BOUND));
    end
    if (delivered_cycle[other_cell] >= delivered_cycle[held_cells[0]]) begin
      fail("pass locked: the lookup of other buckets did not pass the locked one");
    end
    foreach (held_cells[n]) begin
      if (delivered[held_cells[n]].source != CTX_FRESH) begin
        fail($sformatf("pass locked: held lookup %0d delivered %s", n,
                       delivered[held_cells[n]].source.name()));
      end
      if (delivered_cycle[held_cells[n]] - held_taken[n] < longint'(LATENCY_150NS)) begin
        fail($sformatf("pass locked: held lookup %0d of a locked bucket waited only %0d cycles",
                       n, delivered_cycle[held_cells[n]] - held_taken[n]));
      end
      if ((n > 0) && (delivered_cycle[held_cells[n]] <= delivered_cycle[held_cells[n-1]])) begin
        fail($sformatf("pass locked: held lookup %0d was answered before lookup %0d", n, n - 1));
      end
    end
    pass_locked_order();
    check_table();
    for (int index = 0; index < flows.size(); index++) begin
      if (flows[index].in_table) expect_found(index);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Write-backs past a locked bucket
  // ---------------------------------------------------------------------------

  // An insert into two full buckets holds them in a mover for a victim read
  // and two move writes. The next insert has one of them as a candidate and
  // must wait for the lock, and the one after it shares its other bucket, so
  // it must wait behind it and take the second slot there. Inserts of other
  // buckets follow at the packet rate. Each is answered within WRITE_BOUND
  // cycles of being taken, and none is refused.
  localparam int WRITE_BUCKET = 700;
  localparam int WRITE_OTHERS = 200;
  localparam int WRITE_BOUND = 64;

  task automatic test_passwrite();
    bit     ok;
    int     first;
    int     moving;
    int     held;
    int     behind;
    int     passed = 0;
    int     longest_flow = -1;
    longint longest = 0;

    hbm.latency_min = LATENCY_150NS;
    hbm.latency_max = LATENCY_400NS;
    hbm.ready_percent = 100;
    for (int bucket = 0; bucket < 2; bucket++) begin
      for (int way = 0; way < 2; way++) begin
        int flow = new_flow(1'b0, WRITE_BUCKET + bucket, WRITE_BUCKET + 2 + 2 * bucket + way,
                            1 + 2 * bucket + way);
        insert(flow, ok);
        if (!ok || (flows[flow].slot[BBU:1] != BBU'(WRITE_BUCKET + bucket))) begin
          fail("pass write: flow not in its home bucket");
        end
      end
    end
    first  = flows.size();
    moving = new_flow(1'b0, WRITE_BUCKET, WRITE_BUCKET + 1, 5);
    held   = new_flow(1'b0, WRITE_BUCKET, WRITE_BUCKET + 20, 6);
    behind = new_flow(1'b0, WRITE_BUCKET + 20, WRITE_BUCKET + 21, 7);
    for (int index = 0; index < WRITE_OTHERS; index++) begin
      void'(new_flow(1'b0, 2 * index, 2 * index + 1));
    end

    clear_counts();
    wb_streaming = 1'b1;
    stream_inserts(first, WRITE_OTHERS + 3, PACKET_RATE_NUM, PACKET_RATE_DEN);
    wb_streaming = 1'b0;

    for (int flow = behind + 1; flow < flows.size(); flow++) begin
      longint waited = answer_cycle[flow] - accept_cycle[flow];
      if (waited > longest) begin
        longest = waited;
        longest_flow = flow;
      end
      if (answer_cycle[flow] < answer_cycle[held]) passed++;
    end
    $display("PASS WRITE: the move held its buckets %0d cycles, the insert of a held bucket waited %0d",
             answer_cycle[moving] - accept_cycle[moving], answer_cycle[held] - accept_cycle[held]);
    $display("PASS WRITE: %0d inserts of other buckets answered before it, the slowest after %0d cycles, %0d refused",
             passed, longest, wb_refused);

    check_refusals("pass write", WRITE_OTHERS + 3);
    if (wb_refused != 0) fail($sformatf("pass write: %0d inserts refused", wb_refused));
    if (answer_cycle[held] - accept_cycle[held] < longint'(LATENCY_150NS)) begin
      fail("pass write: the insert of a held bucket did not meet the lock");
    end
    if (passed == 0) fail("pass write: no insert of other buckets passed the held one");
    if (longest > longint'(WRITE_BOUND)) begin
      fail($sformatf("pass write: insert %0d of other buckets answered after %0d cycles, more than %0d",
                     longest_flow - behind, longest, WRITE_BOUND));
    end
    if ((flows[held].slot != {BBU'(WRITE_BUCKET + 20), 1'b0}) ||
        (flows[behind].slot != {BBU'(WRITE_BUCKET + 20), 1'b1})) begin
      fail($sformatf("pass write: the two inserts of bucket %0d took slots %0d and %0d out of order",
                     WRITE_BUCKET + 20, flows[held].slot, flows[behind].slot));
    end
    if (answer_cycle[behind] <= answer_cycle[held]) begin
      fail("pass write: the second insert of a bucket was answered before the first");
    end
    check_table();
    for (int index = 0; index < flows.size(); index++) begin
      if (flows[index].in_table) expect_found(index);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Own-key retry beside a mover
  // ---------------------------------------------------------------------------

  // A flow already in the table is inserted again while its key line fails
  // one read, so the insert reads that line in an own-key place. The insert
  // behind it has the flow's full bucket as a candidate and starts a mover
  // there while the read is in flight. The failed read hands the first
  // insert to a mover, which must wait until the other mover releases the
  // bucket, and then finds the flow's record.
  localparam int OWN_LOCK_BUCKET = 400;

  task automatic test_ownlocked();
    bit     ok;
    int     again;
    int     copy;
    int     moving;
    int     resident[4];
    longint line;

    hbm.ready_percent = 100;
    resident[0] = new_flow(1'b0, OWN_LOCK_BUCKET, OWN_LOCK_BUCKET + 1, 9);
    resident[1] = new_flow(1'b0, OWN_LOCK_BUCKET, OWN_LOCK_BUCKET + 10, 5);
    resident[2] = new_flow(1'b0, OWN_LOCK_BUCKET + 2, OWN_LOCK_BUCKET + 11, 6);
    resident[3] = new_flow(1'b0, OWN_LOCK_BUCKET + 2, OWN_LOCK_BUCKET + 12, 6);
    foreach (resident[index]) begin
      insert(resident[index], ok);
      if (!ok || (flows[resident[index]].slot[BBU:1] !=
                  BBU'(OWN_LOCK_BUCKET + ((index < 2) ? 0 : 2)))) begin
        fail("own locked: flow not in its home bucket");
      end
    end
    again = resident[0];

    // The same flow once more, as the binder offers it after a lost answer
    copy = flows.size();
    flows.push_back(flows[again]);
    flows[copy].in_table = 1'b0;
    moving = new_flow(1'b0, OWN_LOCK_BUCKET, OWN_LOCK_BUCKET + 2, 3);
    line = TABLE_LINE_BASE + 2 * longint'(flows[again].slot);
    hbm.fail_reads[line] = 1;

    clear_counts();
    wb_streaming = 1'b1;
    stream_inserts(copy, 2);
    wb_streaming = 1'b0;
    hbm.fail_reads.delete(line);
    $display("OWN LOCKED: the mover answered after %0d cycles, the insert with the failed read after %0d",
             answer_cycle[moving] - accept_cycle[moving], answer_cycle[copy] - accept_cycle[copy]);

    check_refusals("own locked", 2);
    if (wb_refused != 0) fail($sformatf("own locked: %0d inserts found no place", wb_refused));
    if (hbm.fail_reads.exists(line)) fail("own locked: the key line was not read");
    if (memory_record(flows[copy].slot) != flows[copy].record) begin
      fail($sformatf("own locked: the answer names slot %0d, which does not hold the flow",
                     flows[copy].slot));
    end
    if (answer_cycle[copy] <= answer_cycle[moving]) begin
      fail("own locked: the retry was answered before the mover that held its bucket");
    end
    check_table();
    for (int index = 0; index < flows.size(); index++) begin
      if (flows[index].in_table) expect_found(index);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Fingerprint preload
  // ---------------------------------------------------------------------------

`ifdef FTAB_PRELOAD
  task automatic test_preload();
    bit ok;
    bit used[logic [SLOT_W-1:0]];
    int count = 300;
    int extra;
    for (int index = 0; index < count; index++) begin
      logic [SLOT_W-1:0] slots[4];
      int flow = new_flow(index % 2);
      slots[0] = {flows[flow].bucket1, 1'b0};
      slots[1] = {flows[flow].bucket1, 1'b1};
      slots[2] = {flows[flow].bucket2, 1'b0};
      slots[3] = {flows[flow].bucket2, 1'b1};
      for (int candidate = 0; candidate < 4; candidate++) begin
        if (!used.exists(slots[candidate])) begin
          used[slots[candidate]] = 1'b1;
          flows[flow].in_table = 1'b1;
          flows[flow].slot = slots[candidate];
          hbm.poke(TABLE_LINE_BASE + 2 * longint'(slots[candidate]), flows[flow].record.key_line);
          hbm.poke(TABLE_LINE_BASE + 2 * longint'(slots[candidate]) + 1,
                   flows[flow].record.state_line);
          preload.mark(slots[candidate], flows[flow].fp);
          note_slot_flow[slots[candidate]] = flows[flow].flow_id;
          break;
        end
      end
    end
    preload.load();
    for (int flow = 0; flow < count; flow++) begin
      if (flows[flow].in_table) expect_found(flow);
    end
    // Preloaded slots count as taken: an insert never lands on one
    for (int index = 0; index < 100; index++) begin
      extra = new_flow(1'b0);
      insert(extra, ok);
      if (ok && used.exists(flows[extra].slot)) begin
        fail($sformatf("insert %0d took preloaded slot %0d", extra, flows[extra].slot));
      end
      if (ok) used[flows[extra].slot] = 1'b1;
    end
    check_table();
  endtask
`else
  task automatic test_preload();
    fail("the preload test builds with FTAB_PRELOAD");
  endtask
`endif


  // ---------------------------------------------------------------------------
  // Streamed inserts with lookups and moves beside them
  // ---------------------------------------------------------------------------

  bit     wb_streaming = 1'b0;
  int     wb_outstanding[$];
  longint wb_accepts = 0;
  longint wb_first_accept = 0;
  longint wb_last_accept = 0;
  int     wb_refused = 0;
  int     refused_flows[$];
  longint refused_pulses = 0;
  longint full_pulses = 0;
  longint insert_pulses = 0;
  longint accept_cycle[int];
  longint answer_cycle[int];
  longint answer_cycles = 0;
  int     answers = 0;

  always @(posedge clk) begin : stream_monitor
    int flow;
    int match[$];
    if (rst_n && wb_streaming) begin
      if (stat_refused_insert) refused_pulses++;
      if (stat_table_full) full_pulses++;
      if (stat_insert) insert_pulses++;
      if (wb.req_valid && wb.req_ready) begin
        if (wb_accepts == 0) wb_first_accept = hbm.cycle;
        wb_last_accept = hbm.cycle;
        wb_accepts++;
        if (wb_outstanding.size() != 0) accept_cycle[wb_outstanding[$]] = hbm.cycle;
      end
      if (wb.rsp_valid) begin
        if (wb_outstanding.size() == 0) begin
          fail("stream: answer with no write-back");
        end else begin
          match = wb_outstanding.find_first_index(waiting) with (
              id_of_flow[waiting] == int'(wb.rsp.id));
          if (match.size() == 0) begin
            fail($sformatf("stream: answer with ID %0d, which no write-back holds", wb.rsp.id));
            flow = wb_outstanding.pop_front();
          end else begin
            flow = wb_outstanding[match[0]];
            wb_outstanding.delete(match[0]);
            answer_cycle[flow] = hbm.cycle;
            if (accept_cycle.exists(flow)) begin
              answer_cycles += hbm.cycle - accept_cycle[flow];
              answers++;
            end
            id_busy[wb.rsp.id] = 1'b0;
            if ((wb.rsp.engine != ENGINE_W'(flow % ENGINES)) ||
                (wb.rsp.cell_index != CELL_W'(flow % CELLS))) begin
              fail($sformatf("stream: answer with ID %0d names another cell", wb.rsp.id));
            end
          end
          if (wb.rsp.slot_valid && !wb.rsp.table_full) begin
            if (!is_candidate(flow, wb.rsp.slot)) fail("stream: slot is not a candidate");
            flows[flow].in_table = 1'b1;
            flows[flow].slot = wb.rsp.slot;
          end else begin
            wb_refused++;
            refused_flows.push_back(flow);
          end
        end
      end
    end
  end

  // Inserts of flows first .. first + count - 1, offered back to back
  // Answers come in any order and name their write-back by ID. Each
  // write-back holds a free ID until answered, as in the binder.
  bit id_busy   [1 << WB_ID_W];
  int id_of_flow[int];

  // Offers are paced at rate_num / rate_den per cycle, or back to back
  task automatic stream_inserts(int first, int count, int rate_num = 1, int rate_den = 1);
    int issued = 0;
    int credit = 0;
    int backlog = 0;
    int free_ids[$];
    longint accepted_before = wb_accepts;
    while ((wb_accepts - accepted_before) < count) begin
      @(negedge clk);
      credit += rate_num;
      if (credit >= rate_den) begin
        credit -= rate_den;
        backlog++;
      end
      if (wb.req_valid && ((wb_accepts - accepted_before) == issued)) wb.req_valid = 1'b0;
      free_ids = id_busy.find_first_index(busy) with (!busy);
      if (!wb.req_valid && (issued < count) && (free_ids.size() != 0) && (backlog > 0)) begin
        hd_ftab_wb_t request;
        int flow = first + issued;
        backlog--;
        request = '0;
        request.op = WB_INSERT;
        request.engine = ENGINE_W'(flow % ENGINES);
        request.cell_index = CELL_W'(flow % CELLS);
        request.bucket1 = full_bucket(flows[flow].bucket1);
        request.bucket2 = full_bucket(flows[flow].bucket2);
        request.fp = flows[flow].fp;
        request.record = flows[flow].record;
        request.id = WB_ID_W'(free_ids[0]);
        id_busy[free_ids[0]] = 1'b1;
        id_of_flow[flow] = free_ids[0];
        wb_outstanding.push_back(flow);
        wb.req = request;
        wb.req_valid = 1'b1;
        issued++;
      end
    end
    @(negedge clk);
    wb.req_valid = 1'b0;
    while (wb_outstanding.size() != 0) @(posedge clk);
  endtask

  // Lookups of flows already answered, moved flows first
  bit probing = 1'b0;
  int probes = 0;

  task automatic probe_loop(int last_flow);
    int cell_number = 0;
    while (probing) begin
      int flow = -1;
      @(negedge clk);
      if (moved_flows.size() != 0) begin
        flow = moved_flows.pop_front();
      end else begin
        for (int attempt = 0; attempt < 8; attempt++) begin
          int pick = $urandom_range(last_flow);
          if (flows[pick].in_table) begin
            flow = pick;
            break;
          end
        end
      end
      if ((flow >= 0) && flows[flow].in_table) begin
        hd_ctx_req_t req;
        req = '0;
        req.engine = ENGINE_W'(cell_number / CELLS);
        req.cell_index = CELL_W'(cell_number % CELLS);
        cell_number = (cell_number + 1) % (ENGINES * CELLS);
        req.key = flows[flow].key;
        req.flow_id = flows[flow].flow_id;
        req.bucket1 = full_bucket(flows[flow].bucket1);
        req.bucket2 = full_bucket(flows[flow].bucket2);
        req.fp = flows[flow].fp;
        req.tcp_flags = 8'h10;
        rate_expect[{req.engine, req.cell_index}] = flow;
        ctx_req.req = req;
        ctx_req.valid = 1'b1;
        probes++;
        @(posedge clk);
        while (!ctx_req.ready) @(posedge clk);
        @(negedge clk);
        ctx_req.valid = 1'b0;
      end
      repeat (2) @(negedge clk);
    end
  endtask

  task automatic test_stream();
    int  first;
    int  count;
    int  moves_before;
    real rate;

    // Move-free inserts: candidates hold neither the insert's fingerprint nor
    // less than one free slot, so every insert is placed at once
    wb_streaming = 1'b1;
    hbm.ready_percent = 100;
    first = flows.size();
    count = 400;
    for (int index = 0; index < count; index++) begin
      void'(new_flow(1'b0, 2 * index, 2 * index + 1));
    end
    stream_inserts(first, count);
    rate = real'(count) / real'(wb_last_accept - wb_first_accept + 2);
    $display("STREAM: %0d move-free inserts at %0.3f per cycle, %0d refused", count, rate,
             wb_refused);
    hbm.ready_percent = 80;
    if (rate < 0.499) fail($sformatf("stream: %0.3f move-free inserts per cycle", rate));
    if (wb_refused != 0) fail("stream: move-free insert refused");
    check_table();

    // Fill to load 0.5 with random flows while lookups run beside the moves
    // The clear forgets the fingerprints, and the model forgets the records
    table_clear();
    hbm.lines.delete();
    for (int index = 0; index < flows.size(); index++) flows[index].in_table = 1'b0;
    first = flows.size();
    count = 1 << BBU;
    for (int index = 0; index < count; index++) void'(new_flow(index % 2));
    moves_before = moves_seen;
    rate_running = 1'b1;
    probing = 1'b1;
    fork
      probe_loop(first + count - 1);
    join_none
    wb_accepts = 0;
    stream_inserts(first, count);
    probing = 1'b0;
    wait_cycles(2000);
    rate_running = 1'b0;
    rate = real'(count) / real'(wb_last_accept - wb_first_accept + 2);
    $display("STREAM: %0d inserts to load 0.5 at %0.3f per cycle, %0d moves, %0d refused", count,
             rate, moves_seen - moves_before, wb_refused);
    $display("STREAM: %0d lookups beside the inserts", probes);
    if ((moves_seen - moves_before) == 0) fail("stream: no relocation took place");
    if (rate_expect.size() != 0) fail("stream: lookups not delivered");
    check_table();

    // On to load 0.75, where most inserts relocate and chains meet, with the
    // same lookups beside them
    first = flows.size();
    count = 1 << (BBU - 1);
    for (int index = 0; index < count; index++) void'(new_flow(index % 2));
    moves_before = moves_seen;
    wb_refused = 0;
    rate_running = 1'b1;
    probing = 1'b1;
    fork
      probe_loop(first + count - 1);
    join_none
    stream_inserts(first, count);
    probing = 1'b0;
    wait_cycles(2000);
    rate_running = 1'b0;
    $display("STREAM: %0d inserts to load 0.75, %0d moves, %0d refused, %0d lookups", count,
             moves_seen - moves_before, wb_refused, probes);
    if ((moves_seen - moves_before) < count / 8) fail("stream: few relocations at load 0.75");
    if (rate_expect.size() != 0) fail("stream: lookups not delivered at load 0.75");
    wb_streaming = 1'b0;
    check_table();
  endtask

  // ---------------------------------------------------------------------------
  // Inserts at one every two cycles: refusals, own-key inserts and moves
  // ---------------------------------------------------------------------------

  int events_before = 0;

  function automatic void clear_counts();
    events_before = events.size();
    wb_accepts = 0;
    wb_refused = 0;
    refused_flows.delete();
    refused_pulses = 0;
    full_pulses = 0;
    insert_pulses = 0;
  endfunction

  // Refused flows that found no place, by their table-full events
  int full_flows[$];

  // Every refused answer is one refused-insert or one table-full pulse, each
  // table-full pulse has one event naming a refused flow, and every placed
  // answer is one insert pulse
  task automatic check_refusals(string phase, int count);
    int refused_set[int];
    full_flows.delete();
    foreach (refused_flows[index]) refused_set[refused_flows[index]] = 1;
    for (int index = events_before; index < events.size(); index++) begin
      int flow = flow_of_id.exists(events[index].hdr.flow_id) ?
          flow_of_id[events[index].hdr.flow_id] : -1;
      if (events[index].hdr.kind != EVENT_TABLE_FULL) begin
        fail($sformatf("%s: event of kind %0d", phase, events[index].hdr.kind));
      end else if (events[index].hdr.count != '0) begin
        fail($sformatf("%s: table-full event with count %0d", phase, events[index].hdr.count));
      end else if (!refused_set.exists(flow)) begin
        fail($sformatf("%s: table-full event for flow %h, which was not refused", phase,
                       events[index].hdr.flow_id));
      end else begin
        full_flows.push_back(flow);
      end
    end
    if ((refused_pulses + full_pulses) != longint'(wb_refused) ||
        (full_pulses != longint'(full_flows.size()))) begin
      fail($sformatf("%s: %0d refused answers, %0d refused-insert and %0d table-full pulses, %0d events",
                     phase, wb_refused, refused_pulses, full_pulses, full_flows.size()));
    end
    if (insert_pulses != longint'(count - wb_refused)) begin
      fail($sformatf("%s: %0d insert pulses for %0d placed inserts", phase, insert_pulses,
                     count - wb_refused));
    end
  endtask

  // A flow refused for a full queue is unrecorded, and its next insert,
  // offered alone, places it
  task automatic retry_refused(string phase);
    bit ok;
    int retries[$];
    foreach (refused_flows[index]) begin
      int found[$] = full_flows.find_first_index(flow) with (flow == refused_flows[index]);
      if (found.size() == 0) retries.push_back(refused_flows[index]);
    end
    wb_streaming = 1'b0;
    foreach (retries[index]) begin
      insert(retries[index], ok);
      if (!ok) fail($sformatf("%s: flow %0d refused again when retried alone", phase, retries[index]));
    end
    check_table();
  endtask

  task automatic test_refuse();
    int  first;
    int  count = 300;
    real rate;

    // The table port takes a write in one cycle of four, so the move-free
    // inserts back up and the queue fills
    first = flows.size();
    for (int index = 0; index < count; index++) begin
      void'(new_flow(1'b0, 2 * index, 2 * index + 1));
    end
    clear_counts();
    wb_streaming = 1'b1;
    hbm.ready_percent = 25;
    stream_inserts(first, count);
    rate = real'(count) / real'(wb_last_accept - wb_first_accept + 2);
    $display("REFUSE: %0d move-free inserts taken at %0.3f per cycle, %0d placed, %0d refused",
             count, rate, count - wb_refused, wb_refused);
    if (rate < real'(PACKET_RATE_NUM) / real'(PACKET_RATE_DEN)) begin
      fail($sformatf("refuse: write-backs taken at %0.3f per cycle, below 148.8 Mpps", rate));
    end
    if (wb_refused == 0) fail("refuse: no insert was refused, so the case was not reached");
    check_refusals("refuse", count);
    wait_cycles(200);
    check_table();

    hbm.ready_percent = 100;
    retry_refused("refuse");
    $display("REFUSE: %0d refused flows placed when retried", refused_flows.size());
  endtask

  // Own-key inserts: one insert in eight finds a flow with its own
  // fingerprint in bucket1, as at load 0.5, and must read that key line before
  // it is placed. The others find empty buckets.
  task automatic own_key_burst(int count);
    bit  ok;
    int  first;
    real rate;
    for (int index = 0; index < count; index += 8) begin
      void'(new_flow(1'b0, 2 * index, 2 * index + 1, 5));
      insert(flows.size() - 1, ok);
      if (!ok) fail("burst: resident flow refused");
    end
    first = flows.size();
    for (int index = 0; index < count; index++) begin
      void'(new_flow(1'b0, 2 * index, 2 * index + 1, (index % 8 == 0) ? 5 : 6));
    end
    clear_counts();
    wb_streaming = 1'b1;
    stream_inserts(first, count, PACKET_RATE_NUM, PACKET_RATE_DEN);
    rate = real'(count) / real'(wb_last_accept - wb_first_accept + 2);
    $display("BURST: %0d inserts at 148.8 Mpps, %0d of them own-key, taken at %0.3f per cycle, %0d refused",
             count, (count + 7) / 8, rate, wb_refused);
    check_refusals("burst own-key", count);
    if (wb_refused != 0) fail($sformatf("burst: %0d inserts refused beside own-key reads", wb_refused));
    wait_cycles(200);
    check_table();
    retry_refused("burst own-key");
  endtask

  // The same mix back to back, measured only: the table port carries two
  // writes per insert, so the key-line reads don't fit beside inserts at one
  // every two cycles
  task automatic own_key_fast(int count);
    bit  ok;
    int  first;
    int  base = 2 * count;
    real rate;
    for (int index = 0; index < count; index += 8) begin
      void'(new_flow(1'b0, base + 2 * index, base + 2 * index + 1, 5));
      insert(flows.size() - 1, ok);
      if (!ok) fail("burst: resident flow refused");
    end
    first = flows.size();
    for (int index = 0; index < count; index++) begin
      void'(new_flow(1'b0, base + 2 * index, base + 2 * index + 1, (index % 8 == 0) ? 5 : 6));
    end
    clear_counts();
    wb_streaming = 1'b1;
    stream_inserts(first, count);
    rate = real'(count) / real'(wb_last_accept - wb_first_accept + 2);
    $display("BURST: %0d inserts back to back, %0d of them own-key, taken at %0.3f per cycle, %0d refused",
             count, (count + 7) / 8, rate, wb_refused);
    check_refusals("burst own-key back to back", count);
    wait_cycles(200);
    check_table();
    retry_refused("burst own-key back to back");
  endtask

  // Moves: both buckets of each new flow are full of flows whose other
  // bucket is empty, so every insert moves one flow. Lookups of the moved
  // flows run beside. The rate to meet is that of inserts that move a flow
  // when every 64 B frame at 148.8 Mpps starts a flow at load 0.5, 0.35 per
  // cycle times the 9.0% that ftab_fill measures.
  localparam real MOVE_RATE = 0.032;

  task automatic move_burst(int count);
    bit  ok;
    int  first;
    int  moves_before;
    real rate;
    for (int index = 0; index < count; index++) begin
      for (int way = 0; way < 2; way++) begin
        void'(new_flow(1'b0, 4 * index, 4 * index + 2, 7));
        insert(flows.size() - 1, ok);
        if (!ok) fail("burst: resident flow refused");
        void'(new_flow(1'b0, 4 * index + 1, 4 * index + 3, 7));
        insert(flows.size() - 1, ok);
        if (!ok) fail("burst: resident flow refused");
      end
    end
    first = flows.size();
    for (int index = 0; index < count; index++) begin
      void'(new_flow(1'b0, 4 * index, 4 * index + 1, 3));
    end
    clear_counts();
    moves_before = moves_seen;
    answer_cycles = 0;
    answers = 0;
    rate_running = 1'b1;
    probing = 1'b1;
    fork
      probe_loop(first - 1);
    join_none
    wb_streaming = 1'b1;
    stream_inserts(first, count);
    probing = 1'b0;
    wait_cycles(2000);
    rate_running = 1'b0;
    rate = real'(count) / real'(wb_last_accept - wb_first_accept + 2);
    $display("BURST: %0d inserts with one move each taken at %0.3f per cycle, %0d moves, %0d refused",
             count, rate, moves_seen - moves_before, wb_refused);
    $display("BURST: %0d refused for a full queue, %0d found no place beside lookups that hold the victims",
             refused_pulses, full_pulses);
    $display("BURST: %0d lookups beside the moves", probes);
    $display("BURST: an insert with a move is answered %0.1f cycles after it is taken, on average",
             real'(answer_cycles) / real'(answers));
    if (rate < MOVE_RATE) begin
      fail($sformatf("burst: write-backs with moves taken at %0.3f per cycle, below %0.3f", rate,
                     MOVE_RATE));
    end
    check_refusals("burst moves", count);
    if (refused_pulses != 0) begin
      fail($sformatf("burst: %0d inserts with moves refused for a full queue", refused_pulses));
    end
    if (rate_expect.size() != 0) fail("burst: lookups not delivered");
    check_table();
  endtask

  task automatic test_burst();
    hbm.latency_min = LATENCY_150NS;
    hbm.latency_max = LATENCY_400NS;
    hbm.ready_percent = 100;
    own_key_burst(200);
    own_key_fast(200);
    table_clear();
    hbm.lines.delete();
    for (int index = 0; index < flows.size(); index++) flows[index].in_table = 1'b0;
    move_burst(100);
  endtask

  // ---------------------------------------------------------------------------
  // New flows at the packet rate
  // ---------------------------------------------------------------------------

  // Every 64 B frame at 148.8 Mpps is of a new flow with random buckets: its
  // lookup at the packet rate, and its insert NEW_LAG cycles later, also at
  // the packet rate, with the binder's 16 write-back IDs. Each of NEW_SEEDS
  // seeds starts from an empty table of 2^BBU buckets, and no insert may be
  // refused.
  localparam int NEW_FLOWS = 4000;
  localparam int NEW_SEEDS = 16;
  localparam int NEW_LAG = 300;

  task automatic lookups_in_order(int first, int count, output longint stalls);
    int credit = 0;
    int backlog = 0;
    int issued = 0;
    int cell_number = 0;
    bit taken = 1'b0;
    stalls = 0;
    while ((issued < count) || ctx_req.valid) begin
      @(negedge clk);
      if (taken) ctx_req.valid = 1'b0;
      credit += PACKET_RATE_NUM;
      if (credit >= PACKET_RATE_DEN) begin
        credit -= PACKET_RATE_DEN;
        backlog++;
      end
      if (!ctx_req.valid && (backlog > 0) && (issued < count)) begin
        hd_ctx_req_t req;
        int flow = first + issued;
        req = '0;
        req.engine = ENGINE_W'(cell_number / CELLS);
        req.cell_index = CELL_W'(cell_number % CELLS);
        cell_number = (cell_number + 1) % (ENGINES * CELLS);
        req.key = flows[flow].key;
        req.flow_id = flows[flow].flow_id;
        req.bucket1 = full_bucket(flows[flow].bucket1);
        req.bucket2 = full_bucket(flows[flow].bucket2);
        req.fp = flows[flow].fp;
        req.tcp_flags = 8'h10;
        req.timestamp = 64'(hbm.cycle);
        ctx_req.req = req;
        ctx_req.valid = 1'b1;
        issued++;
        backlog--;
      end
      @(posedge clk);
      taken = ctx_req.valid && ctx_req.ready;
      if (ctx_req.valid && !ctx_req.ready) stalls++;
    end
  endtask

  task automatic test_newflows();
    int     first;
    int     moves_before;
    int     refused_total = 0;
    longint stalls;
    real    rate;

    hbm.latency_min = LATENCY_150NS;
    hbm.latency_max = LATENCY_400NS;
    hbm.ready_percent = 100;
    for (int seed = 1; seed <= NEW_SEEDS; seed++) begin
      process::self().srandom(seed);
      table_clear();
      hbm.lines.delete();
      foreach (flows[index]) flows[index].in_table = 1'b0;
      first = flows.size();
      for (int index = 0; index < NEW_FLOWS; index++) void'(new_flow(1'b0));

      clear_counts();
      moves_before = moves_seen;
      wb_streaming = 1'b1;
      fork
        lookups_in_order(first, NEW_FLOWS, stalls);
        begin
          wait_cycles(NEW_LAG);
          stream_inserts(first, NEW_FLOWS, PACKET_RATE_NUM, PACKET_RATE_DEN);
        end
      join
      wb_streaming = 1'b0;
      rate = real'(NEW_FLOWS - 1) / real'(wb_last_accept - wb_first_accept);
      $display("NEW FLOWS: seed %0d: %0d inserts taken at %0.3f per cycle, %0d moves, %0d refused, %0d found no place, lookups waited %0d cycles",
               seed, NEW_FLOWS, rate, moves_seen - moves_before, refused_pulses, full_pulses,
               stalls);
      check_refusals($sformatf("new flows seed %0d", seed), NEW_FLOWS);
      if (refused_pulses != 0) begin
        fail($sformatf("new flows: seed %0d refused %0d inserts", seed, refused_pulses));
      end
      refused_total += int'(refused_pulses);
      wait_cycles(200);
      check_table();
    end
    $display("NEW FLOWS: %0d seeds of %0d new flows, %0d inserts refused", NEW_SEEDS, NEW_FLOWS,
             refused_total);
  endtask

  // ---------------------------------------------------------------------------
  // Half-open aging
  // ---------------------------------------------------------------------------

`ifdef FTAB_HALFAGE
  localparam int AGE_TIMEOUT = 100;
  localparam logic [TIME_W-1:0] AGE_NOW = 64'h1_0000_0000 + 64'd200_000;
  localparam logic [TIME_W-1:0] AGE_THRESHOLD = AGE_NOW - 64'(AGE_TIMEOUT) * 64'd1024;
  localparam int AGE_RACE_SET = 20;

  // Refreshes of the race set seen in the cycle the sweep reads that set, and
  // cycles the sweep held off the set behind a write still in flight
  int race_reads = 0;
  int race_holds = 0;

  always @(posedge clk) begin
    if (rst_n && (TEST == "halfage")) begin
      if (dut.u_ftab.u_half.stage0_sweep &&
          (dut.u_ftab.u_half.stage0_op.set == HALF_SET_BITS'(AGE_RACE_SET)) &&
          dut.u_ftab.u_half.accept && (dut.u_ftab.u_half.op_kind == HALF_WRITE) &&
          (dut.u_ftab.u_half.op_set == HALF_SET_BITS'(AGE_RACE_SET))) begin
        race_reads++;
      end
      if (dut.u_ftab.u_half.sweep_armed && !dut.u_ftab.u_half.op_valid &&
          dut.u_ftab.u_half.sweep_hazard &&
          (dut.u_ftab.u_half.sweep_set == HALF_SET_BITS'(AGE_RACE_SET))) begin
        race_holds++;
      end
    end
  end

  function automatic hd_record_t aged_record(int index, logic [TIME_W-1:0] created,
                                             logic [TIME_W-1:0] last_time);
    hd_record_t record = handshake_record(index, $urandom, $urandom);
    record.key_line.created = created;
    record.state_line.last_time = LAST_TIME_W'(last_time >> LAST_TIME_SHIFT);
    return record;
  endfunction

  task automatic test_halfage();
    int                      set_of     [8] = '{5, 9, 5, 5, 9, 5, 9, 9};
    bit                      expires    [8] = '{1, 1, 0, 0, 1, 1, 0, 0};
    logic       [TIME_W-1:0] created    [8];
    logic       [TIME_W-1:0] last       [8];
    int                      aged       [8];
    hd_record_t              records    [8];
    int                      clock_flow;
    int                      race_flow;
    int                      stale_flow;
    hd_record_t              race_old;
    hd_record_t              race_fresh;
    hd_record_t              stale;

    // Last times on both sides of the threshold, across the 32-bit boundary.
    // The record keeps the last time in units of 1,024 ns, and the table
    // takes the end of that unit, so the expiring side ends one unit early.
    created[0] = 64'h1_0000_0000 - 64'd3000;
    last[0]    = 64'h1_0000_0000 + 64'd1000;
    created[1] = 64'h1_0000_0000 + 64'd50_000;
    last[1]    = (AGE_THRESHOLD & ~64'd1023) - 64'd1;
    created[2] = 64'h1_0000_0000 + 64'd50_000;
    last[2]    = AGE_THRESHOLD;
    created[3] = 64'h1_0000_0000 - 64'd3000;
    last[3]    = AGE_NOW - 64'd10;
    created[4] = 64'd1000;
    last[4]    = 64'd6000;
    created[5] = 64'h1_0000_0000 - 64'd10;
    last[5]    = created[5] + 64'd50_000;
    created[6] = 64'h1_0000_0000 - 64'd10;
    last[6]    = AGE_THRESHOLD;
    created[7] = AGE_NOW - 64'd5;
    last[7]    = AGE_NOW;
    for (int index = 0; index < 8; index++) begin
      aged[index] = new_flow(1'b1, -1, -1, -1, set_of[index] + index * (1 << HALF_SET_BITS));
      records[index] = aged_record(aged[index], created[index], last[index]);
      half_open(aged[index], records[index]);
    end
    clock_flow = new_flow(1'b1, -1, -1, -1, 33);

    // A timeout of zero keeps every entry
    cfg.timeout_closed = '0;
    request_time = AGE_NOW;
    time_ns = AGE_NOW;
    expect_fresh(clock_flow, 8'h02);
    wait_cycles(300);
    for (int index = 0; index < 8; index++) expect_half(aged[index], records[index]);

    // Exactly the entries older than the timeout go
    cfg.timeout_closed = 32'(AGE_TIMEOUT);
    wait_cycles(300);
    for (int index = 0; index < 8; index++) begin
      if (expires[index]) begin
        expect_fresh(aged[index], 8'h02);
      end else begin
        expect_half(aged[index], records[index]);
      end
    end

    // Refreshes at every phase of the sweep, including the cycle it reads the
    // set, keep the entry, and a stale neighbour still goes. The stale copies
    // are written just after the sweep has passed the set, so they are still
    // there when the refresh meets the sweep.
    race_flow  = new_flow(1'b1, -1, -1, -1, AGE_RACE_SET + 64);
    stale_flow = new_flow(1'b1, -1, -1, -1, AGE_RACE_SET + 128);
    race_old   = aged_record(race_flow, 64'd100, 64'd200);
    race_fresh = aged_record(race_flow, AGE_NOW - 64'd100, AGE_NOW - 64'd20);
    stale      = aged_record(stale_flow, 64'd100, 64'd300);
    for (int delay = 0; delay < 48; delay++) begin
      @(posedge clk);
      while (dut.u_ftab.u_half.sweep_set != HALF_SET_BITS'(AGE_RACE_SET + 1)) @(posedge clk);
      half_open(race_flow, race_old);
      half_open(stale_flow, stale);
      @(posedge clk);
      while (dut.u_ftab.u_half.sweep_set != HALF_SET_BITS'(AGE_RACE_SET - 24)) @(posedge clk);
      wait_cycles(delay);
      half_open(race_flow, race_fresh);
      expect_half(race_flow, race_fresh);
    end
    wait_cycles(300);
    expect_fresh(stale_flow, 8'h02);
    expect_half(race_flow, race_fresh);
    $display("halfage: %0d refreshes in the sweep read cycle, %0d cycles held", race_reads,
             race_holds);
    if (race_reads == 0) fail("no refresh met the sweep read of its set");
    if (race_holds == 0) fail("the sweep was never held behind a refresh");
    request_time = '0;
    time_ns = '0;
    cfg.timeout_closed = '0;
    check_table();
  endtask
`else
  task automatic test_halfage();
    fail("the half-open aging test builds with FTAB_HALFAGE");
  endtask
`endif

`include "ftab_park_tests.svh"

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    process::self().srandom(SEED);
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    table_clear();
    case (TEST)
      "lookup":  test_lookup();
      "collide": test_collide();
      "insdel":  test_insdel();
      "reloc":   test_reloc();
      "full":    test_full();
      "half":    test_half();
      "flood":   test_flood();
      "reuse":   test_reuse();
      "reread":  test_reread();
      "task":    test_task();
      "clear":   test_clear();
      "clearslice": test_clearslice();
      "readfail": test_readfail();
      "ownfail": test_ownfail();
      "clearpaused": test_clearpaused();
      "fill":    test_fill();
      "rate":    test_rate();
      "preload": test_preload();
      "stream":  test_stream();
      "refuse":  test_refuse();
      "burst":   test_burst();
      "halfage": test_halfage();
      "halfrecord": test_halfrecord();
      "halftime": test_halftime();
      "park":    test_park();
      "retry":   test_retry();
      "clearretry": test_clearretry();
      "passlocked": test_passlocked();
      "passwrite": test_passwrite();
      "ownlocked": test_ownlocked();
      "newflows": test_newflows();
      default:   fail({"unknown test ", TEST});
    endcase
    wait_cycles(50);
    if (moves_seen != 0 && stamps_checked == 0) fail("no notice stamp checked");
    $display("ftab_%s: %0d notice stamps checked against their key lines", TEST, stamps_checked);
    if (errors == 0) begin
      $display("RESULT: PASS ftab_%s%s", TEST, SUFFIX);
    end else begin
      $display("RESULT: FAIL ftab_%s%s %0d errors", TEST, SUFFIX, errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("RESULT: FAIL ftab_%s%s watchdog after %0d cycles", TEST, SUFFIX, WATCHDOG);
    $finish;
  end

endmodule
