// =============================================================================
// ftab_tb.sv: flow table testbench with table model and checks
// =============================================================================

module ftab_tb #(
    parameter string TEST          = "lookup",
    parameter int    BBU           = 10,
    parameter int    HALF_SET_BITS = 6,
    parameter int    SEED          = 1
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
  logic clear_start;
  logic clear_busy;
  logic stat_insert;
  logic stat_remove;
  logic stat_table_full;
  logic stat_half_open_hit;
  logic stat_untracked;

  hd_ftab #(
      .BUCKET_BITS_USED(BBU),
      .HALF_SET_BITS   (HALF_SET_BITS),
      .SLOT_SOURCES    (2)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .ctx_req           (ctx_req),
      .ctx_dlv           (ctx_dlv),
      .wb                (wb),
      .slot_task         (slot_task),
      .control           (control),
      .ctl_done          (ctl_done),
      .mem_ctx           (mem_ctx),
      .mem_table         (mem_table),
      .event_out         (event_out),
      .clear_start       (clear_start),
      .clear_busy        (clear_busy),
      .stat_insert       (stat_insert),
      .stat_remove       (stat_remove),
      .stat_table_full   (stat_table_full),
      .stat_half_open_hit(stat_half_open_hit),
      .stat_untracked    (stat_untracked)
  );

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
    flow.record.state_line.last_time = {$urandom, $urandom};
    flow.record.state_line.dir0.packets = $urandom;
    flow.record.state_line.dir1.packets = $urandom;
    flow.record.state_line.dir0.bytes = {8'd0, $urandom};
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
    return flows.size() - 1;
  endfunction

  function automatic bit is_candidate(int index, logic [SLOT_W-1:0] slot);
    return (slot[BBU:1] == flows[index].bucket1) || (slot[BBU:1] == flows[index].bucket2);
  endfunction

  function automatic hd_record_t memory_record(logic [SLOT_W-1:0] slot);
    hd_record_t record;
    record.key_line   = hbm.peek(TABLE_LINE_BASE + 2 * longint'(slot));
    record.state_line = hbm.peek(TABLE_LINE_BASE + 2 * longint'(slot) + 1);
    return record;
  endfunction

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
  end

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
    request.bucket1 = BUCKET_BITS'(flows[index].bucket1);
    request.bucket2 = BUCKET_BITS'(flows[index].bucket2);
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

  // One context request; the delivery for its cell is returned
  int next_cell = 0;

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
    req.bucket1 = BUCKET_BITS'(flows[index].bucket1);
    req.bucket2 = BUCKET_BITS'(flows[index].bucket2);
    req.fp = flows[index].fp;
    req.is_tcp = flows[index].key.protocol == PROTO_TCP;
    req.dir = dir;
    req.tcp_flags = flags;
    req.seq = seq;
    req.ack = ack;
    req.timestamp = 64'h1234_0000 + 64'(index);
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
    record.state_line.last_time = record.key_line.created + 64'd5000;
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
    // A poisoned line gives an untracked context
    hbm.poisoned[TABLE_LINE_BASE+2*longint'(flows[5].slot)+1] = 1'b1;
    request(5, dlv);
    if (dlv.source != CTX_UNTRACKED || dlv.slot_valid) fail("read error not untracked");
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
  task automatic build_tree(int levels_full, output int top_bucket1, output int top_bucket2);
    bit ok;
    int level_buckets[$];
    int next_buckets[$];
    int next_free = 100;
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
    longint writes_before;
    build_tree(4, bucket1, bucket2);
    flow = new_flow(1'b0, bucket1, bucket2);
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

  // Fill to load 0.5, then count reads per lookup
  task automatic test_fill();
    bit ok;
    int failures = 0;
    int target = 1 << BBU;
    int present;
    longint reads;
    real present_reads, absent_reads;
    for (int index = 0; index < target; index++) begin
      void'(new_flow(1'b0));
      insert(index, ok);
      if (!ok) failures++;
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
    if (present_reads < 1.0) fail("present keys read less than once");
  endtask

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
      "fill":    test_fill();
      default:   fail({"unknown test ", TEST});
    endcase
    wait_cycles(50);
    if (errors == 0) begin
      $display("RESULT: PASS ftab_%s", TEST);
    end else begin
      $display("RESULT: FAIL ftab_%s %0d errors", TEST, errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("RESULT: FAIL ftab_%s watchdog after %0d cycles", TEST, WATCHDOG);
    $finish;
  end

endmodule
