// =============================================================================
// ftab_park_tests.svh: whole half-open records, parked ways and retries
// =============================================================================

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------

  typedef struct {
    longint     cycle;
    hd_lookup_t lookup;
  } retry_seen_t;

  longint      park_cycle = 0;
  longint      refusal_cycles[$];
  int          park_refusals = 0;
  retry_seen_t retries_seen[$];

  always @(posedge clk) begin
    park_cycle++;
    if (rst_n && stat_park_refused) begin
      park_refusals++;
    end
    if (rst_n && stat_refused_insert) begin
      refusal_cycles.push_back(park_cycle);
    end
    if (rst_n && control.valid && control.ready && (control.req.kind == TASK_RETRY)) begin
      retries_seen.push_back('{park_cycle, control.req});
    end
  end

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------

  // Every field random but the flow's identity
  function automatic hd_record_t random_record(int index, hd_flow_state_e state);
    hd_record_t record;
    for (int word = 0; word < $bits(hd_record_t) / 32; word++) begin
      record[32*word+:32] = $urandom();
    end
    record.key_line.flags[KEY_LINE_VALID] = 1'b1;
    record.key_line.key = flows[index].key;
    record.key_line.flow_id = flows[index].flow_id;
    record.key_line.hashes = flows[index].record.key_line.hashes;
    record.state_line.state = state;
    record.state_line.flags.parked = 1'b0;
    record.state_line.load_number = load_number;
    return record;
  endfunction

  // A context parked after a refused insert: no holder, parked bit set
  function automatic hd_record_t parked_record(int index, logic [TIME_W-1:0] last_ns = 64'd0);
    hd_record_t record;
    record = random_record(index, FLOW_ESTABLISHED);
    record.state_line.flags.parked = 1'b1;
    record.state_line.holder_valid = 1'b0;
    record.state_line.holder = '0;
    record.state_line.last_time = LAST_TIME_W'(last_ns >> LAST_TIME_SHIFT);
    return record;
  endfunction

  // What a delivery from the half-open table must carry: the whole record,
  // with the timer field of HBM records zero
  function automatic hd_record_t delivered_half(hd_record_t record);
    hd_record_t expected;
    expected = record;
    expected.key_line.timer_valid = 1'b0;
    expected.key_line.timer_spare = '0;
    expected.key_line.timer_tick = '0;
    return expected;
  endfunction

  task automatic expect_record(string name, int index, hd_record_t expected,
                               logic [7:0] flags = 8'h10);
    hd_ctx_dlv_t dlv;
    request(index, dlv, flags);
    if (dlv.source != CTX_FROM_HALF_OPEN) begin
      fail($sformatf("%s: flow %0d from %s, expected the half-open table", name, index,
                     dlv.source.name()));
    end else if (dlv.slot_valid) begin
      fail($sformatf("%s: flow %0d delivered with a slot", name, index));
    end else if (dlv.record != expected) begin
      fail($sformatf("%s: flow %0d record differs", name, index));
      for (int word = 0; word < $bits(hd_record_t) / 32; word++) begin
        if (dlv.record[32*word+:32] != expected[32*word+:32]) begin
          $display("  bits %0d-%0d: %h, expected %h", 32 * word + 31, 32 * word,
                   dlv.record[32*word+:32], expected[32*word+:32]);
        end
      end
    end
  endtask

  function automatic int set_flow(int set, int member);
    return new_flow(1'b1, -1, -1, -1, set + member * (1 << HALF_SET_BITS));
  endfunction

  // ---------------------------------------------------------------------------
  // Whole records and the load number
  // ---------------------------------------------------------------------------

  task automatic test_halfrecord();
    int         flow_syn;
    int         flow_ack;
    hd_record_t record_syn;
    hd_record_t record_ack;

    // Every field comes back, through a SYN and through a frame that also
    // reads HBM
    flow_syn   = set_flow(12, 0);
    flow_ack   = set_flow(12, 1);
    record_syn = random_record(flow_syn, FLOW_SYN_SENT);
    record_ack = random_record(flow_ack, FLOW_SYN_RCVD);
    half_open(flow_syn, record_syn);
    half_open(flow_ack, record_ack);
    expect_record("SYN", flow_syn, delivered_half(record_syn), 8'h02);
    expect_record("ACK", flow_ack, delivered_half(record_ack), 8'h10);
    expect_record("second read", flow_syn, delivered_half(record_syn), 8'h10);

    // A load moves every entry to the new number with both automata at the
    // root, and changes nothing else
    load_number = load_number + 8'd1;
    wait_cycles(4 * (1 << HALF_SET_BITS));
    record_syn.state_line.load_number = load_number;
    record_syn.state_line.dir0.astate = '0;
    record_syn.state_line.dir1.astate = '0;
    record_ack.state_line.load_number = load_number;
    record_ack.state_line.dir0.astate = '0;
    record_ack.state_line.dir1.astate = '0;
    expect_record("renumbered SYN", flow_syn, delivered_half(record_syn), 8'h02);
    expect_record("renumbered ACK", flow_ack, delivered_half(record_ack), 8'h10);

    // An entry written under the current number keeps its automaton state
    record_syn = random_record(flow_syn, FLOW_SYN_SENT);
    half_open(flow_syn, record_syn);
    wait_cycles(4 * (1 << HALF_SET_BITS));
    expect_record("current number", flow_syn, delivered_half(record_syn), 8'h02);
    check_table();
  endtask

  // ---------------------------------------------------------------------------
  // Aging by time_ns alone
  // ---------------------------------------------------------------------------

  task automatic test_halftime();
    localparam logic [TIME_W-1:0] START = 64'd40_000_000;
    int         older;
    int         newer;
    hd_record_t record_older;
    hd_record_t record_newer;

    // Requests carry a time that would age nothing, so only time_ns can
    cfg.timeout_closed = 32'd100;
    request_time = 64'd1;
    time_ns = START;
    older = set_flow(20, 0);
    newer = set_flow(21, 0);
    record_older = handshake_record(older, $urandom, $urandom);
    record_older.state_line.last_time = LAST_TIME_W'((START - 64'd50_000) >> LAST_TIME_SHIFT);
    record_newer = handshake_record(newer, $urandom, $urandom);
    record_newer.state_line.last_time = LAST_TIME_W'(START >> LAST_TIME_SHIFT);
    half_open(older, record_older);
    half_open(newer, record_newer);
    wait_cycles(300);
    expect_half(older, record_older);
    expect_half(newer, record_newer);

    // Time moves with no traffic at all: the older entry passes the timeout
    time_ns = START + 64'd80_000;
    wait_cycles(300);
    expect_fresh(older, 8'h02);
    expect_half(newer, record_newer);

    time_ns = START + 64'd200_000;
    wait_cycles(300);
    expect_fresh(newer, 8'h02);

    cfg.timeout_closed = '0;
    request_time = '0;
    time_ns = '0;
    check_table();
  endtask

  // ---------------------------------------------------------------------------
  // Parked ways
  // ---------------------------------------------------------------------------

  task automatic test_park();
    int         parked       [4];
    hd_record_t parked_rec   [4];
    int         syn;
    hd_record_t syn_rec;
    int         answered;
    hd_record_t answered_rec;
    int         refusals_before;
    int         old_parked;
    int         old_handshake;
    hd_record_t old_parked_rec;
    hd_record_t old_handshake_rec;

    // Four parked ways refuse a new context, which is counted once
    for (int member = 0; member < 4; member++) begin
      parked[member] = set_flow(3, member);
      parked_rec[member] = parked_record(parked[member]);
      half_open(parked[member], parked_rec[member]);
    end
    refusals_before = park_refusals;
    syn = set_flow(3, 4);
    syn_rec = handshake_record(syn, $urandom, 32'd0);
    syn_rec.state_line.state = FLOW_SYN_SENT;
    half_open(syn, syn_rec);
    wait_cycles(10);
    if (park_refusals != refusals_before + 1) begin
      fail($sformatf("park: %0d refusals counted for one refused context",
                     park_refusals - refusals_before));
    end
    expect_fresh(syn, 8'h02);
    for (int member = 0; member < 4; member++) begin
      expect_record("four parked", parked[member], delivered_half(parked_rec[member]));
    end

    // A rewrite of a parked context in place is no refusal
    parked_rec[2] = parked_record(parked[2]);
    half_open(parked[2], parked_rec[2]);
    wait_cycles(10);
    if (park_refusals != refusals_before + 1) fail("park: a rewrite in place was refused");
    expect_record("rewritten", parked[2], delivered_half(parked_rec[2]));

    // A full set replaces its one handshake way, even when a parked way is
    // older
    for (int member = 0; member < 4; member++) begin
      parked[member] = set_flow(5, member);
    end
    parked_rec[0] = parked_record(parked[0]);
    half_open(parked[0], parked_rec[0]);
    answered = set_flow(5, 4);
    answered_rec = handshake_record(answered, $urandom, $urandom);
    half_open(answered, answered_rec);
    for (int member = 1; member < 3; member++) begin
      parked_rec[member] = parked_record(parked[member]);
      half_open(parked[member], parked_rec[member]);
    end
    syn = set_flow(5, 5);
    syn_rec = handshake_record(syn, $urandom, 32'd0);
    syn_rec.state_line.state = FLOW_SYN_SENT;
    half_open(syn, syn_rec);
    expect_fresh(answered, 8'h02);
    expect_half(syn, syn_rec);
    for (int member = 0; member < 3; member++) begin
      expect_record("three parked", parked[member], delivered_half(parked_rec[member]));
    end
    if (park_refusals != refusals_before + 1) fail("park: a set with a handshake way refused");

    // The sweep ages handshake ways and leaves parked ones
    time_ns = 64'd90_000_000;
    old_parked = set_flow(7, 0);
    old_handshake = set_flow(7, 1);
    old_parked_rec = parked_record(old_parked, 64'd1_000_000);
    old_handshake_rec = handshake_record(old_handshake, $urandom, $urandom);
    old_handshake_rec.state_line.last_time = LAST_TIME_W'(64'd1_000_000 >> LAST_TIME_SHIFT);
    half_open(old_parked, old_parked_rec);
    half_open(old_handshake, old_handshake_rec);
    cfg.timeout_closed = 32'd100;
    wait_cycles(300);
    expect_fresh(old_handshake, 8'h02);
    expect_record("aged parked", old_parked, delivered_half(old_parked_rec));
    cfg.timeout_closed = '0;
    time_ns = '0;
    check_table();
  endtask

  // ---------------------------------------------------------------------------
  // Retries
  // ---------------------------------------------------------------------------

  task automatic wait_retries(int count, int limit);
    int waited = 0;
    while ((retries_seen.size() < count) && (waited < limit)) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // The retries from first on name these flows in this order, each with its
  // key and hashes, and keep their pace
  task automatic check_retries(string name, int first, int expected[$]);
    if (retries_seen.size() != first + expected.size()) begin
      fail($sformatf("%s: %0d retries, expected %0d", name, retries_seen.size() - first,
                     expected.size()));
      return;
    end
    foreach (expected[position]) begin
      hd_lookup_t lookup;
      int index;
      index  = expected[position];
      lookup = retries_seen[first+position].lookup;
      if ((lookup.key != flows[index].key) || (lookup.flow_id != flows[index].flow_id) ||
          (lookup.bucket1 != BUCKET_BITS'(flows[index].bucket1)) ||
          (lookup.bucket2 != BUCKET_BITS'(flows[index].bucket2)) ||
          (lookup.fp != flows[index].fp) || !lookup.is_tcp || lookup.slot_valid ||
          (lookup.tcp_flags != '0)) begin
        fail($sformatf("%s: retry %0d is not the task of flow %0d", name, position, index));
      end
      if ((first + position > 0) &&
          (retries_seen[first+position].cycle - retries_seen[first+position-1].cycle < 16)) begin
        fail($sformatf("%s: retry %0d follows the one before within 16 cycles", name, position));
      end
    end
  endtask

  task automatic test_retry();
    int         sets     [6] = '{9, 9, 10, 9, 11, 10};
    int         parked   [$];
    int         order    [$];
    int         first;
    int         stream_first;
    int         held     [$];
    int         late;

    // Every parked way is retried once, oldest first
    for (int index = 0; index < 6; index++) begin
      parked.push_back(set_flow(sets[index], index));
      half_open(parked[index], parked_record(parked[index]));
    end
    wait_retries(6, 4000);
    check_retries("parked once", 0, parked);
    wait_cycles(2000);
    check_retries("no repeat", 0, parked);

    // A context parked again is queued again, at the end
    first = retries_seen.size();
    half_open(parked[3], parked_record(parked[3]));
    half_open(parked[1], parked_record(parked[1]));
    wait_retries(first + 2, 4000);
    order = '{parked[3], parked[1]};
    check_retries("parked again", first, order);

    // Retries wait while inserts are refused. The parks outpace the retries,
    // so some are still queued when the refusals begin.
    first = retries_seen.size();
    for (int index = 0; index < 40; index++) begin
      held.push_back(set_flow(14 + index % 10, index / 10));
      half_open(held[index], parked_record(held[index]));
    end
    stream_first = flows.size();
    for (int index = 0; index < 300; index++) begin
      void'(new_flow(1'b0, 2 * index, 2 * index + 1));
    end
    refusal_cycles.delete();
    clear_counts();
    wb_streaming = 1'b1;
    hbm.ready_percent = 25;
    stream_inserts(stream_first, 300);
    hbm.ready_percent = 100;
    wb_streaming = 1'b0;
    if (refusal_cycles.size() == 0) begin
      fail("retry: no insert was refused, so the wait was not reached");
    end
    wait_retries(first + 40, 8000);
    check_retries("around refusals", first, held);
    late = 0;
    for (int index = first; index < retries_seen.size(); index++) begin
      foreach (refusal_cycles[refusal]) begin
        if ((refusal_cycles[refusal] < retries_seen[index].cycle - 8) &&
            (refusal_cycles[refusal] > retries_seen[index].cycle - 1024)) begin
          fail($sformatf("retry: sent %0d cycles after a refusal",
                         retries_seen[index].cycle - refusal_cycles[refusal]));
          break;
        end
      end
      if ((refusal_cycles.size() > 0) && (retries_seen[index].cycle > refusal_cycles[0])) begin
        late++;
      end
    end
    $display("RETRY: %0d retries, %0d refusals, %0d retries held until the refusals ended",
             retries_seen.size(), refusal_cycles.size(), late);
    if (late == 0) fail("retry: no retry was waiting when the refusals began");
    check_table();
  endtask

  // ---------------------------------------------------------------------------
  // Clear behind a retry
  // ---------------------------------------------------------------------------

  // The context manager takes nothing while a retry holds the control port,
  // and an expiry task's lookup waits behind it. That lookup was never on the
  // port, so the clear must refuse it, and only the retry may come out after
  // the clear.
  task automatic test_clearretry();
    logic          [HANDLE_W-1:0] task_tag = HANDLE_W'(50);
    bit            ok;
    int            flow;
    int            parked;
    hd_slot_task_t request_value;
    int            waited;
    int            retries;

    flow = new_flow(1'b1);
    insert(flow, ok);
    if (!ok) fail("clear retry: insert refused");
    control.ready = 1'b0;
    dones.delete();

    // Retry on the port
    parked = set_flow(9, 0);
    half_open(parked, parked_record(parked));
    waited = 0;
    while (!control.valid && (waited < 4000)) begin
      @(posedge clk);
      waited++;
    end
    if (!control.valid || (control.req.kind != TASK_RETRY)) begin
      fail("clear retry: no retry on the control port");
    end

    // Task lookup queued behind it
    request_value         = '0;
    request_value.kind    = TASK_EXPIRY;
    request_value.slot    = flows[flow].slot;
    request_value.flow_id = flows[flow].flow_id;
    request_value.tag     = task_tag;
    @(negedge clk);
    task_valid[0] = 1'b1;
    task_req[0]   = request_value;
    @(posedge clk);
    while (!task_ready[0]) @(posedge clk);
    @(negedge clk);
    task_valid[0] = 1'b0;
    wait_cycles(300);
    if (!control.valid || (control.req.kind != TASK_RETRY)) begin
      fail("clear retry: the retry left the port before it was taken");
    end
    if (dones.size() != 0) fail("clear retry: the task was answered before the clear");

    // Clear, then the port is taken again
    clear_bounded("clear retry");
    wait_cycles(50);
    if ((dones.size() != 1) || dones[0].found || (dones[0].tag != task_tag)) begin
      fail($sformatf("clear retry: %0d refusals after the clear, expected one of tag %0d",
                     dones.size(), task_tag));
    end
    @(negedge clk);
    control.ready = 1'b1;
    retries = 0;
    for (int cycle = 0; cycle < 500; cycle++) begin
      @(posedge clk);
      if (control.valid && control.ready) begin
        if (control.req.kind == TASK_RETRY) begin
          retries++;
        end else begin
          fail($sformatf("clear retry: lookup of kind %s tag %0d taken after the clear",
                         control.req.kind.name(), control.req.handle));
        end
      end
    end
    if (retries != 1) fail($sformatf("clear retry: %0d retries taken, expected 1", retries));
    if (dones.size() != 1) begin
      fail($sformatf("clear retry: %0d refusals in all, expected 1", dones.size()));
    end
    flows[flow].in_table = 1'b0;
    flows[parked].in_table = 1'b0;
    expect_fresh(new_flow(1'b0));
  endtask
