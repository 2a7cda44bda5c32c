// =============================================================================
// tb_ref_selftest.sv: reference model against independent expectations
// =============================================================================

`timescale 1ns / 1ps

module tb_ref_selftest;
  import hd_pkg::*;
  import hd_tb_pkg::*;
  import hd_ref_pkg::*;

  int errors = 0;
  int checks = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 30) $display("ERROR ref_selftest: %s", what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Hashes against published values
  // ---------------------------------------------------------------------------

  task automatic check_hashes();
    hd_ref_cfg cfg = new();
    bytes_t rss_input = '{
        8'h42,
        8'h09,
        8'h95,
        8'hBB,
        8'hA1,
        8'h8E,
        8'h64,
        8'h50,
        8'h0A,
        8'hEA,
        8'h06,
        8'hE6
    };
    check(ref_crc32(str_bytes("123456789")) == 32'hCBF4_3926, "crc32 check value");
    // The RSS verification vector for 66.9.149.187:2794 to 161.142.100.80:1766
    check(ref_toeplitz(rss_input, cfg.secret) == 32'h51CC_C178, $sformatf(
          "Toeplitz verification vector gives %08x", ref_toeplitz(rss_input, cfg.secret)));
  endtask

  // ---------------------------------------------------------------------------
  // Generated flows: keys, hashes, hits and gaps
  // ---------------------------------------------------------------------------

  // Case files carry fields that these checks read past
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic check_case(string path, hd_ref_automaton automaton);
    bytes_t frames[$];
    string lines[$];
    hd_ref_cfg cfg = new();
    hd_ref_model model;
    int want_hits[string];
    int got_hits[string];
    int want_gaps[string];
    int got_gaps[string];
    int keys = 0;

    check(read_case_file(path, frames, lines), {"cannot read ", path});
    check(frames.size() > 0, {"no frames in ", path});
    model = new(cfg, automaton);
    foreach (frames[i]) begin
      hd_frame frame = make_frame(frames[i], i);
      frame.ts = 1000 + 64'(i) * 100;
      void'(model.process(frame));
    end

    foreach (lines[i]) begin
      int index, dir, offset, pattern;
      bit [31:0] flow_id, hash, seq, length;
      if (lines[i][0] == "X") begin
        hd_ref_desc desc;
        void'($sscanf(lines[i], "X %d %h %h %d", index, flow_id, hash, dir));
        desc = ref_parse(frames[index], cfg);
        check(desc.err == ERR_NONE, $sformatf("%s frame %0d class %0d", path, index, desc.err));
        check(desc.flow_id == flow_id && desc.toeplitz == hash && int'(desc.dir) == dir, $sformatf(
              "%s frame %0d: flow %08x hash %08x dir %0d, expected %08x %08x %0d",
              path,
              index,
              desc.flow_id,
              desc.toeplitz,
              desc.dir,
              flow_id,
              hash,
              dir
              ));
        keys++;
      end else if (lines[i][0] == "H") begin
        void'($sscanf(lines[i], "H %h %d %d %d", flow_id, dir, offset, pattern));
        want_hits[$sformatf("%08x/%0d/%0d/%0d", flow_id, dir, offset, pattern)]++;
      end else if (lines[i][0] == "G") begin
        void'($sscanf(lines[i], "G %h %d %d %d", flow_id, dir, seq, length));
        want_gaps[$sformatf("%08x/%0d/%08x/%0d", flow_id, dir, seq, length)]++;
      end
    end
    check(keys == frames.size(), $sformatf(
          "%s: %0d key lines for %0d frames", path, keys, frames.size()));

    foreach (model.blocks[b]) begin
      for (int i = 0; i < model.blocks[b].pattern.size(); i++) begin
        got_hits[hd_ref_scoreboard::hit_text(model.blocks[b], i)]++;
      end
    end
    foreach (model.events[e]) begin
      hd_alert_body_t body = hd_alert_body_t'(model.events[e].body);
      if (model.events[e].hdr.kind == EVENT_ALERT && model.events[e].hdr.reason == ALERT_GAP) begin
        got_gaps[$sformatf("%08x/%0d/%08x/%0d", model.events[e].hdr.flow_id, body.dir, body.seq,
                           body.length)]++;
      end
    end
    check(got_hits == want_hits, $sformatf(
          "%s: model hits %0d keys, independent scan %0d", path, got_hits.size(), want_hits.size()
          ));
    foreach (want_hits[k]) begin
      check(got_hits.exists(k) && got_hits[k] == want_hits[k], {path, ": hit missing ", k});
    end
    foreach (got_hits[k]) check(want_hits.exists(k), {path, ": extra hit ", k});
    check(got_gaps == want_gaps, $sformatf(
          "%s: gaps %0d, expected %0d", path, got_gaps.size(), want_gaps.size()));
    $display("ref_selftest: %s: %0d frames, %0d hits, %0d gaps", path, frames.size(),
             want_hits.size(), want_gaps.size());
  endtask

  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Segment store against hand-worked cases
  // ---------------------------------------------------------------------------

  function automatic hd_ref_conn seg_conn(int number);
    hd_ref_pkt  ends = new();
    hd_ref_conn conn;
    ends.src = 128'(32'h0AC0_0000 + number);
    ends.dst = 128'(32'h0AC1_0001);
    ends.sport = 16'(33000 + number);
    ends.dport = 16'd80;
    conn = new(ends, 32'hFFFF_FFF0, 32'h0100_0000);
    return conn;
  endfunction

  function automatic hd_ref_expect seg_send(hd_ref_model model, bytes_t data);
    hd_frame frame = make_frame(data, model.expects.size());
    frame.ts = 5000 + 64'(model.expects.size()) * 100;
    return model.process(frame);
  endfunction

  // Hits as "pattern@offset", sorted
  function automatic string seg_hits(hd_ref_model model);
    string hits[$];
    string text = "";
    foreach (model.blocks[b]) begin
      foreach (model.blocks[b].pattern[i]) begin
        hits.push_back($sformatf(
                       "%0d@%0d",
                       model.blocks[b].pattern[i],
                       model.blocks[b].base + 64'(model.blocks[b].offset[i])
                       ));
      end
    end
    hits.sort();
    foreach (hits[i]) text = {text, " ", hits[i]};
    return text;
  endfunction

  function automatic int seg_events(hd_ref_model model, hd_event_type_e kind, int reason = -1);
    int total = 0;
    foreach (model.events[e]) begin
      if (model.events[e].hdr.kind == kind && (reason < 0 || int'(model.events[e].hdr.reason) == reason))
        total++;
    end
    return total;
  endfunction

  // Client stream 0 to 599 with "attack" at 195 (ends at 200) and at 395
  task automatic check_segment_store(hd_ref_automaton automaton);
    hd_ref_cfg cfg = new();
    hd_ref_model model;
    hd_ref_conn conn;
    hd_ref_expect sent[$];
    bytes_t data = ref_filler(600);
    bytes_t literal = automaton.patterns[0];
    bytes_t changed;
    hd_evict_body_t body;
    foreach (literal[k]) data[195+k] = literal[k];
    foreach (literal[k]) data[395+k] = literal[k];

    // Reversed segments are held and scanned once in sequence order, and
    // the fill completes after the last of them
    model = new(cfg, automaton);
    conn  = seg_conn(1);
    void'(seg_send(model, conn.syn()));
    void'(seg_send(model, conn.syn_ack()));
    void'(seg_send(model, conn.ack()));
    sent.delete();
    for (int start = 400; start >= 0; start -= 200) begin
      sent.push_back(seg_send(model, conn.data_at(0, data[start:start+200-1], start)));
    end
    check(seg_hits(model) == " 0@200 0@400 1@200 1@400", {"held segments, hits", seg_hits(model)});
    check(sent[1].order < sent[0].order && sent[0].order < sent[2].order,
          "held frames complete in sequence order, then the fill");
    check(sent[0].send && sent[1].send && sent[2].send, "held frames sent");
    check(model.counters[CNT_HELD_DROPS] == 0 && seg_events(model, EVENT_ALERT) == 0,
          "no drop or alert for held segments");

    // An in-order segment whose bytes differ from a held frame is dropped
    // with one conflict alert; the true fill then reads the frame back
    model = new(cfg, automaton);
    conn  = seg_conn(2);
    void'(seg_send(model, conn.syn()));
    void'(seg_send(model, conn.syn_ack()));
    void'(seg_send(model, conn.ack()));
    sent.delete();
    sent.push_back(seg_send(model, conn.data_at(0, data[150:249], 150)));
    changed = data[0:199];
    changed[160] ^= 8'h01;
    sent.push_back(seg_send(model, conn.data_at(0, changed, 0)));
    sent.push_back(seg_send(model, conn.data_at(0, data[0:199], 0)));
    check(!sent[1].send && sent[0].send && sent[2].send, "changed fill dropped, others sent");
    check(seg_events(model, EVENT_ALERT, ALERT_CONFLICT) == 1, "one conflict alert");
    check(seg_hits(model) == " 0@200 1@200", {"conflict case, hits", seg_hits(model)});

    // Nine disjoint holds: the ninth is refused. A segment starting inside
    // a run of three is held, and one that touches three runs is refused
    // with an unchecked-overlap alert.
    model = new(cfg, automaton);
    conn  = seg_conn(3);
    void'(seg_send(model, conn.syn()));
    void'(seg_send(model, conn.syn_ack()));
    void'(seg_send(model, conn.ack()));
    for (int hole = 0; hole < 9; hole++)
      void'(seg_send(model, conn.data_at(0, data[0:9], 20 * hole + 10)));
    check(model.counters[CNT_HELD_DROPS] == 1, "ninth hole refused");
    model = new(cfg, automaton);
    conn  = seg_conn(4);
    void'(seg_send(model, conn.syn()));
    void'(seg_send(model, conn.syn_ack()));
    void'(seg_send(model, conn.ack()));
    for (int start = 100; start < 400; start += 100)
      void'(seg_send(model, conn.data_at(0, data[start:start+100-1], start)));
    sent.delete();
    sent.push_back(seg_send(model, conn.data_at(0, data[150:249], 150)));
    check(sent[0].held && model.counters[CNT_HELD_DROPS] == 0 && seg_events(
          model, EVENT_ALERT, ALERT_UNCHECKED) == 0, "hold inside a run taken");
    model = new(cfg, automaton);
    conn  = seg_conn(4);
    void'(seg_send(model, conn.syn()));
    void'(seg_send(model, conn.syn_ack()));
    void'(seg_send(model, conn.ack()));
    for (int start = 100; start < 600; start += 200)
      void'(seg_send(model, conn.data_at(0, data[start:start+100-1], start)));
    sent.delete();
    sent.push_back(seg_send(model, conn.data_at(0, data[150:549], 150)));
    check(!sent[0].send && model.counters[CNT_HELD_DROPS] == 0 && seg_events(
          model, EVENT_ALERT, ALERT_UNCHECKED) == 1, "unchecked overlap refused");

    // An RST at the scan point releases both runs: one eviction event with
    // the ranges 10..99 and 200..299, the automaton back at the root, and
    // the held literal at 395 reported at its own offset. The first four
    // bytes of "attack" end the scanned bytes and its last two start the
    // first run, so a release that kept the automaton state would hit at 101.
    for (int k = 0; k < 4; k++) data[6+k] = literal[k];
    data[100] = literal[4];
    data[101] = literal[5];
    model = new(cfg, automaton);
    conn  = seg_conn(5);
    void'(seg_send(model, conn.syn()));
    void'(seg_send(model, conn.syn_ack()));
    void'(seg_send(model, conn.ack()));
    void'(seg_send(model, conn.data_at(0, data[0:9], 0)));
    void'(seg_send(model, conn.data_at(0, data[100:199], 100)));
    void'(seg_send(model, conn.data_at(0, data[300:499], 300)));
    void'(seg_send(model, conn.segment(0, 8'h04, '{}, conn.client_isn + 1 + 10, 0)));
    check(seg_events(model, EVENT_EVICTION) == 1 && model.counters[CNT_EVICTIONS] == 1,
          "one eviction event for the release");
    // Reason 3 (release), and two chunks freed: frames of 154 B and 254 B
    foreach (model.events[e]) begin
      if (model.events[e].hdr.kind == EVENT_EVICTION) begin
        body = hd_evict_body_t'(model.events[e].body);
        check(model.events[e].hdr.reason == 8'd3 && model.events[e].hdr.count == 32'd2 &&
              model.events[e].hdr.flags == 16'd0, "release record reason, count and flags");
      end
    end
    check(
        body.ranges[0].valid && body.ranges[0].start_seq == conn.client_isn + 11 &&
          body.ranges[0].length == 90 && body.ranges[1].valid &&
          body.ranges[1].start_seq == conn.client_isn + 201 && body.ranges[1].length == 100 &&
          !body.ranges[2].valid,
        "release ranges");
    check(seg_hits(model) == " 0@400 1@400", {"release, hits", seg_hits(model)});

    // The same holder evicted by the block: placed from the event's ranges
    model = new(cfg, automaton);
    conn  = seg_conn(6);
    begin
      hd_event_t eviction = '0;
      body = '0;
      body.ranges[0] = '{
          valid: 1'b1,
          dir: 1'b0,
          spare: '0,
          length: 24'd90,
          start_seq: conn.client_isn + 11
      };
      body.ranges[1] = '{
          valid: 1'b1,
          dir: 1'b0,
          spare: '0,
          length: 24'd100,
          start_seq: conn.client_isn + 201
      };
      eviction.hdr.kind = EVENT_EVICTION;
      eviction.hdr.time_ns = 64'd5900;
      eviction.hdr.count = 32'd2;
      eviction.body = EVENT_BODY_W'(body);
      void'(seg_send(model, conn.syn()));
      eviction.hdr.flow_id = ref_parse(model.expects[0].data, cfg).flow_id;
      model.seg.add_pending(eviction);
      void'(seg_send(model, conn.syn_ack()));
      void'(seg_send(model, conn.ack()));
      void'(seg_send(model, conn.data_at(0, data[0:9], 0)));
      void'(seg_send(model, conn.data_at(0, data[100:199], 100)));
      void'(seg_send(model, conn.data_at(0, data[300:499], 300)));
      void'(seg_send(model, conn.data_at(0, data[500:599], 500)));
      model.seg.finish(model);
      check(
          model.seg.evictions_matched == 1 && model.seg.errors.size() == 0 &&
            model.counters[CNT_EVICTIONS] == 1,
          "block eviction placed");
      check(seg_hits(model) == " 0@400 1@400", {"eviction, hits", seg_hits(model)});
      check(model.flows[model.flow_order[0]].dirs[0].next_seq == conn.client_isn + 601,
            "scan point after the eviction");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Handshake payloads, early data and parked contexts, hand-worked
  // ---------------------------------------------------------------------------

  function automatic int alerts_of(hd_ref_model model, int reason);
    return seg_events(model, EVENT_ALERT, reason);
  endfunction

  task automatic check_handshake_rules(hd_ref_automaton automaton);
    hd_ref_cfg cfg = new();
    hd_ref_model model;
    hd_ref_conn conn;
    hd_ref_expect sent[$];
    hd_ref_desc stripped;
    bytes_t data = ref_filler(600);
    bytes_t literal = automaton.patterns[0];
    bytes_t early = ref_filler(30);
    bit [31:0] first_server_isn;
    hd_evict_body_t body;
    foreach (literal[k]) data[195+k] = literal[k];
    foreach (literal[k]) data[395+k] = literal[k];
    foreach (literal[k]) early[10+k] = literal[k];

    // Fast Open: the SYN's payload is removed and not scanned, a SYN-ACK
    // acknowledging one byte of it is dropped, a repeated SYN-ACK sets the
    // responder's ISN again, and the bytes sent again after the handshake
    // are scanned from offset 0
    model = new(cfg, automaton);
    conn  = seg_conn(11);
    sent.push_back(seg_send(model, conn.segment(0, 8'h02, early, conn.client_isn, 0)));
    conn.client_seq = conn.client_isn + 1;
    stripped = ref_parse(sent[0].data, cfg);
    check(sent[0].send && sent[0].data.size() == 60 && stripped.err == ERR_NONE &&
          stripped.payload_len == 0 && stripped.seq == conn.client_isn,
          "SYN leaves without its payload, with valid checksums");
    check(alerts_of(model, ALERT_SYN_DATA) == 1 && model.counters[INDEX_SYN_DATA] == 1,
          "one SYN-data alert, SYN_DATA 1");
    sent.push_back(seg_send(model, conn.segment(1, 8'h12, '{}, conn.server_isn,
                                               conn.client_isn + 2)));
    check(!sent[1].send && alerts_of(model, REF_ALERT_SYNACK_ACK) == 1 &&
          model.counters[INDEX_SYNACK_DROPS] == 1 &&
          model.flows[model.flow_order[0]].state == FLOW_SYN_SENT,
          "SYN-ACK past the ISN plus one dropped with an alert, state kept");
    first_server_isn = conn.server_isn;
    sent.push_back(seg_send(model, conn.syn_ack()));
    conn.server_isn = first_server_isn + 32'd5000;
    sent.push_back(seg_send(model, conn.syn_ack()));
    check(sent[2].send && sent[3].send &&
          model.flows[model.flow_order[0]].dirs[1].isn == first_server_isn + 32'd5000,
          "responder's ISN taken from the later SYN-ACK");
    sent.push_back(seg_send(model, conn.ack()));
    check(model.flows[model.flow_order[0]].state == FLOW_ESTABLISHED,
          "established on the ACK of the later ISN");
    sent.push_back(seg_send(model, conn.data(0, early)));
    check(seg_hits(model) == $sformatf(" 0@%0d 1@%0d", 9 + literal.size(), 9 + literal.size()),
          {"Fast Open bytes sent again, hits", seg_hits(model)});

    // Data above the scan point before ESTABLISHED is dropped, and no
    // segment is held
    model = new(cfg, automaton);
    conn  = seg_conn(12);
    void'(seg_send(model, conn.syn()));
    void'(seg_send(model, conn.syn_ack()));
    sent.delete();
    sent.push_back(seg_send(model, conn.data_at(0, data[100:199], 100)));
    check(!sent[0].send && model.counters[INDEX_EARLY_DATA_DROPS] == 1 &&
          model.counters[CNT_HELD_SEGMENTS] == 0 && model.counters[CNT_HELD_DROPS] == 0,
          "early data dropped and counted, nothing held");

    // SYN payload dropped by policy
    cfg.syn_data_verdict = VERDICT_DROP;
    model = new(cfg, automaton);
    conn  = seg_conn(13);
    sent.delete();
    sent.push_back(seg_send(model, conn.segment(0, 8'h02, early, conn.client_isn, 0)));
    check(!sent[0].send && model.counters[INDEX_SYN_DATA] == 1 &&
          alerts_of(model, ALERT_SYN_DATA) == 1 && model.blocks.size() == 0,
          "SYN with payload dropped by policy, alert and SYN_DATA");
    cfg.syn_data_verdict = VERDICT_FORWARD;

    // A refused insert first releases the held frame in order, after its
    // skipped range, with one event of reason 3, and then parks the context.
    // The release leaves the scan point at 200, so a segment at 300 is
    // dropped as above the scan point of a parked context until the retry,
    // and the frames from 200 on are in order after it.
    model = new(cfg, automaton);
    model.refused_after[3] = 1'b1;
    model.retry_before[5] = 1'b1;
    conn = seg_conn(14);
    void'(seg_send(model, conn.syn()));
    void'(seg_send(model, conn.syn_ack()));
    void'(seg_send(model, conn.ack()));
    sent.delete();
    sent.push_back(seg_send(model, conn.data_at(0, data[100:199], 100)));
    sent.push_back(seg_send(model, conn.data_at(0, data[300:399], 300)));
    sent.push_back(seg_send(model, conn.data_at(0, data[200:299], 200)));
    sent.push_back(seg_send(model, conn.data_at(0, data[300:399], 300)));
    sent.push_back(seg_send(model, conn.data_at(0, data[0:99], 0)));
    model.seg.finish(model);
    check(model.refusals == 1 && model.counters[CNT_REFUSED_INSERTS] == 1 &&
          seg_events(model, EVENT_EVICTION, 3) == 1 && seg_events(model, EVENT_EVICTION) == 1 &&
          model.counters[CNT_EVICTIONS] == 1,
          "refusal of a holding flow, one event of reason 3");
    foreach (model.events[e]) begin
      if (model.events[e].hdr.kind == EVENT_EVICTION) body = hd_evict_body_t'(model.events[e].body);
    end
    check(body.ranges[0].valid && body.ranges[0].start_seq == conn.client_isn + 1 &&
          body.ranges[0].length == 100 && !body.ranges[1].valid,
          "refusal release range");
    check(sent[0].send && !sent[1].send && sent[2].send && sent[3].send && sent[4].send,
          "held frame sent at the refusal, parked drop, later frames sent");
    check(model.counters[INDEX_PARKED_DROPS] == 1 && model.counters[CNT_HELD_SEGMENTS] == 1,
          "PARKED_DROPS 1, one frame held");
    check(seg_hits(model) == " 0@200 1@200", {"parked flow, hits", seg_hits(model)});
    check(model.flows[model.flow_order[0]].record && !model.flows[model.flow_order[0]].parked &&
          !model.insertable(model.flows[model.flow_order[0]]),
          "parked flow inserted by its retry, not refused again");
    check(model.flows[model.flow_order[0]].state_line()[LINE_PARKED] == 1'b0,
          "record not marked parked");
  endtask

  // ---------------------------------------------------------------------------
  // Busy comparisons taken from the block's egress, hand-worked
  // ---------------------------------------------------------------------------

  // Frames 0 to 3 open the flow and append [0, 100). Frame 4 resends
  // [0, 100) and frame 5 brings [100, 200) in order, and the block sent
  // neither. Frame 6 resends [0, 100) and was sent.
  function automatic hd_ref_model busy_run(hd_ref_automaton automaton, bit open,
                                           ref hd_ref_expect sent[$]);
    hd_ref_cfg cfg = new();
    hd_ref_model model = new(cfg, automaton);
    hd_ref_conn conn = seg_conn(21);
    bytes_t data = ref_filler(200);
    bit left[int] = '{0: 1'b1, 1: 1'b1, 2: 1'b1, 3: 1'b1, 6: 1'b1};
    model.retain = new(RETAIN_WINDOW_MAX, 64'd1 << 20);
    model.retain.busy_open = open;
    model.parked_by_output(left);
    sent.delete();
    sent.push_back(seg_send(model, conn.syn()));
    sent.push_back(seg_send(model, conn.syn_ack()));
    sent.push_back(seg_send(model, conn.ack()));
    sent.push_back(seg_send(model, conn.data_at(0, data[0:99], 0)));
    sent.push_back(seg_send(model, conn.data_at(0, data[0:99], 0)));
    sent.push_back(seg_send(model, conn.data_at(0, data[100:199], 100)));
    sent.push_back(seg_send(model, conn.data_at(0, data[0:99], 0)));
    return model;
  endfunction

  task automatic check_busy_drops(hd_ref_automaton automaton);
    hd_ref_expect sent[$];
    hd_ref_model model = busy_run(automaton, 1'b1, sent);
    hd_ref_dir side = model.flows[model.flow_order[0]].dirs[0];
    check(!sent[4].send && model.retain.counter(INDEX_RETAIN_BUSY_DROPS) == 1 &&
          model.retain.counter(INDEX_RETAIN_CONFLICTS) == 0 && side.packets == 5,
          "unsent equal comparison taken as busy, no state change");
    check(sent[5].send && side.offset_of(side.next_seq) == 200,
          "unsent in-order segment without a comparison still expected to leave");
    check(sent[6].send && model.retain.compared == 2 && model.counters[CNT_RETRANSMIT] == 1,
          "sent comparison forwarded as a retransmission");

    model = busy_run(automaton, 1'b0, sent);
    check(sent[4].send && model.retain.counter(INDEX_RETAIN_BUSY_DROPS) == 0,
          "no busy drop unless the test leaves it open");
  endtask

  // ---------------------------------------------------------------------------
  // Image against the automaton it was written from
  // ---------------------------------------------------------------------------

  function automatic int le(bytes_t data, int at, int count);
    int value = 0;
    for (int i = count - 1; i >= 0; i--) value = (value << 8) | int'(data[at+i]);
    return value;
  endfunction

  task automatic check_image(hd_ref_automaton automaton);
    bytes_t image = automaton.image();
    int state_image = 0;
    int state_model = 0;
    int states = le(image, 4, 4);
    check(le(image, 0, 4) == 'h4341_4448, "image magic");
    check(image.size() == 32768 + 64 * states, "image size");
    for (int step = 0; step < 20000; step++) begin
      byte unsigned value = (step % 3 == 0) ? automaton.patterns[step%5][(step/3)%
          automaton.patterns[step%5].size()] : 8'($urandom);
      int hits_model[$];
      int hits_image[$];
      int cls = int'(image[64+value]);
      int index;
      state_model = automaton.step(state_model, value, hits_model);
      state_image = le(image, 32768 + 64 * state_image + 2 * cls, 2) & 'hFFF;
      index = le(image, 1024 + 4 * state_image, 4);
      for (int e = 0; e < ((index >> 16) & 'hFFF); e++) begin
        hits_image.push_back(le(image, 17408 + 2 * ((index & 'hFFFF) + e), 2) & 'h1FF);
      end
      hits_model.sort();
      hits_image.sort();
      check(state_model == state_image && hits_model == hits_image, $sformatf(
            "image walk differs at step %0d", step));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Parser against the parser unit's generated cases
  // ---------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  task automatic check_parse_cases(string name);
    int fd_cfg = $fopen({"dv/tests/cases/", name, "_cfg.hex"}, "r");
    int fd_frames = $fopen({"dv/tests/cases/", name, "_frames.hex"}, "r");
    int fd_expect = $fopen({"dv/tests/cases/", name, "_expect.hex"}, "r");
    hd_ref_cfg cfg = new();
    string line;
    string secret_text;
    int mask, min_ttl, drop, count;
    int compared = 0;

    check(fd_cfg != 0 && fd_frames != 0 && fd_expect != 0, {"cannot read cases ", name});
    if (fd_cfg == 0 || fd_frames == 0 || fd_expect == 0) return;
    void'($fgets(line, fd_cfg));
    void'($fgets(line, fd_cfg));
    void'($sscanf(line, "%h %h %h %s", mask, min_ttl, drop, secret_text));
    cfg.field_mask = 5'(mask);
    cfg.min_ttl = 8'(min_ttl);
    for (int w = 0; w < 12; w++) cfg.secret[w] = 32'(secret_text.substr(8 * w, 8 * w + 7).atohex());
    void'($fgets(line, fd_frames));
    void'($fgets(line, fd_frames));
    void'($sscanf(line, "%h", count));
    void'($fgets(line, fd_expect));
    for (int f = 0; f < count; f++) begin
      int length;
      longint ts;
      bytes_t data;
      hd_ref_desc desc;
      int err, full, ipv6, tcp, dir;
      string key_text;
      bit [31:0] flow_id;
      int bucket1, bucket2, fp;
      void'($fgets(line, fd_frames));
      void'($sscanf(line, "%h %h", length, ts));
      for (int beat = 0; beat < (length + 63) / 64; beat++) begin
        void'($fgets(line, fd_frames));
        for (int lane = 0; lane < 64; lane++) begin
          if (64 * beat + lane < length) begin
            data.push_back(8'(line.substr(2 * (63 - lane), 2 * (63 - lane) + 1).atohex()));
          end
        end
      end
      void'($fgets(line, fd_expect));
      void'($sscanf(
          line,
          "%h %h %h %h %h %s %h %h %h %h",
          err,
          full,
          ipv6,
          tcp,
          dir,
          key_text,
          flow_id,
          bucket1,
          bucket2,
          fp
      ));
      desc = ref_parse(data, cfg);
      check(int'(desc.err) == err, $sformatf(
            "%s frame %0d: class %0d, parser cases give %0d", name, f, desc.err, err));
      if (full != 0 && int'(desc.err) == err) begin
        check(
            desc.key_text == key_text && desc.flow_id == flow_id && int'(desc.dir) == dir &&
              desc.bucket1 == bucket1 && desc.bucket2 == bucket2 && int'(desc.fp) == fp,
            $sformatf("%s frame %0d: key fields differ", name, f));
      end
      compared++;
    end
    $fclose(fd_cfg);
    $fclose(fd_frames);
    $fclose(fd_expect);
    $display("ref_selftest: %s: %0d frames compared", name, compared);
  endtask

  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Frame builder and error classes
  // ---------------------------------------------------------------------------

  task automatic check_classes();
    hd_ref_cfg cfg = new();
    hd_ref_pkt pkt = new();
    bytes_t data;
    pkt.src = 128'h0A00_0001;
    pkt.dst = 128'h0A00_0002;
    pkt.sport = 16'd1000;
    pkt.dport = 16'd2000;
    pkt.payload = str_bytes("hello");
    check(ref_parse(pkt.build(), cfg).err == ERR_NONE, "UDP frame class");
    data = pkt.build();
    data = data[0:58];
    check(ref_parse(data, cfg).err == ERR_RUNT, "runt");
    pkt.proto = 8'd6;
    check(ref_parse(pkt.build(), cfg).err == ERR_NONE, "TCP frame class");
    data = pkt.build();
    data[data.size()-20] ^= 8'h01;
    check(ref_parse(data, cfg).err == ERR_L4_CSUM, "TCP checksum");
    data = pkt.build();
    data[24] ^= 8'h01;
    check(ref_parse(data, cfg).err == ERR_IP_CSUM, "IP checksum");
    pkt.ipv6 = 1'b1;
    pkt.ext_type = '{8'd0, 8'd60, 8'd43};
    check(ref_parse(pkt.build(), cfg).err == ERR_EXT_CHAIN, "extension chain");
    pkt.ext_type = '{8'd0, 8'd60};
    check(ref_parse(pkt.build(), cfg).err == ERR_NONE, "two extension headers");
    pkt.dst   = pkt.src;
    pkt.dport = pkt.sport;
    check(ref_parse(pkt.build(), cfg).err == ERR_LAND, "land");
  endtask

  // ---------------------------------------------------------------------------
  // Host record layouts against the byte tables of the specification
  // ---------------------------------------------------------------------------

  // The model builds records in the package's structures and the scoreboard
  // decodes the block's bytes with the same ones, so a field placed wrongly
  // there would pass both. These checks pin every field to its bytes.
  function automatic bytes_t event_bytes(hd_event_t value);
    bytes_t data;
    for (int i = 0; i < $bits(hd_event_hdr_t) / 8; i++) data.push_back(value.hdr[8*i+:8]);
    for (int i = 0; i < EVENT_BODY_W / 8; i++) data.push_back(value.body[8*i+:8]);
    return data;
  endfunction

  function automatic longint unsigned le_field(bytes_t data, int at, int count);
    longint unsigned value = 0;
    for (int i = count - 1; i >= 0; i--) value = (value << 8) | longint'(data[at+i]);
    return value;
  endfunction

  function automatic void check_field(bytes_t data, int at, int count, longint unsigned want,
                                      string what);
    check(le_field(data, at, count) == want, $sformatf(
          "%s at bytes %0d to %0d: %0h, expected %0h",
          what,
          at,
          at + count - 1,
          le_field(
              data, at, count
          ),
          want
          ));
  endfunction

  task automatic check_layouts();
    hd_ref_cfg cfg = new();
    hd_ref_model model = new(cfg, null);
    hd_ref_pkt pkt = new();
    hd_ref_desc desc;
    hd_ref_flow flow;
    hd_event_t value;
    hd_hit_hdr_t hit;
    bit [255:0] hit_value;
    bytes_t data;
    bytes_t hit_data;
    bit key_ok = 1'b1;

    pkt.src = 128'h0A01_0203;
    pkt.dst = 128'h0A04_0506;
    pkt.sport = 16'd1111;
    pkt.dport = 16'd2222;
    pkt.proto = 8'd6;
    desc = ref_parse(pkt.build(), cfg);
    flow = new(desc);
    flow.created = 64'h0102_0304_0506_0708;
    flow.last_time = 64'h1112_1314_1516_1718;
    flow.end_reason = END_FIN;
    flow.dirs[0].packets = 32'h2122_2324;
    flow.dirs[0].bytes = 40'h25_2627_2829;
    flow.dirs[0].tcp_flags = 8'h2A;
    flow.dirs[1].packets = 32'h3132_3334;
    flow.dirs[1].bytes = 40'h35_3637_3839;
    flow.dirs[1].tcp_flags = 8'h3A;
    model.add_flow_end(flow);
    value = model.events[0];
    value.hdr.slot = 32'h4142_4344;
    value.hdr.time_ns = 64'h5152_5354_5556_5758;
    data = event_bytes(value);
    check(data.size() == 128, "event record size");
    check_field(data, 0, 1, 4, "flow-end kind");
    check_field(data, 1, 1, 1, "flow-end reason");
    check_field(data, 8, 4, 'h4142_4344, "event slot");
    check_field(data, 12, 4, desc.flow_id, "event flow ID");
    check_field(data, 16, 8, 'h5152_5354_5556_5758, "event time");
    check_field(data, 24, 3, 0, "direction 0 spare");
    check_field(data, 27, 1, 'h2A, "direction 0 TCP flags");
    check_field(data, 28, 8, 'h25_2627_2829, "direction 0 bytes");
    check_field(data, 36, 4, 'h2122_2324, "direction 0 packets");
    check_field(data, 43, 1, 'h3A, "direction 1 TCP flags");
    check_field(data, 44, 8, 'h35_3637_3839, "direction 1 bytes");
    check_field(data, 52, 4, 'h3132_3334, "direction 1 packets");
    check_field(data, 56, 8, 'h1112_1314_1516_1718, "flow-end last time");
    check_field(data, 64, 8, 'h0102_0304_0506_0708, "flow-end first time");
    // The key is a 41-byte little-endian field, key byte 0 highest, as in
    // the key line
    foreach (desc.key[j]) if (data[72+40-j] != desc.key[j]) key_ok = 1'b0;
    check(key_ok, "flow-end key at bytes 72 to 112");
    for (int i = 113; i < 128; i++) check(data[i] == 0, $sformatf("flow-end byte %0d not zero", i));

    model.add_alert(flow, ALERT_GAP, 1, 32'h6162_6364, 32'h7172_7374);
    value = model.events[1];
    data  = event_bytes(value);
    check_field(data, 0, 1, 1, "alert kind");
    check_field(data, 1, 1, 5, "gap alert reason");
    check_field(data, 2, 2, 1, "alert direction flag");
    check_field(data, 24, 4, 'h7172_7374, "alert sequence length");
    check_field(data, 28, 4, 'h6162_6364, "alert sequence number");
    check_field(data, 32, 1, 1, "alert direction");
    key_ok = 1'b1;
    foreach (desc.key[j]) if (data[33+40-j] != desc.key[j]) key_ok = 1'b0;
    check(key_ok, "alert key at bytes 33 to 73");

    hit = '0;
    hit.marker = HIT_MARKER;
    hit.entries = 16'h0102;
    hit.dir = 8'd1;
    hit.flags = 8'h01;
    hit.engine = 16'h0304;
    hit.slot = 32'h0506_0708;
    hit.flow_id = 32'h090A_0B0C;
    hit.base_offset = 64'h1112_1314_1516_1718;
    hit.timestamp = 64'h2122_2324_2526_2728;
    hit_value = hit;
    for (int i = 0; i < 32; i++) hit_data.push_back(hit_value[8*i+:8]);
    check_field(hit_data, 0, 2, 'h4842, "hit marker");
    check_field(hit_data, 2, 2, 'h0102, "hit entries");
    check_field(hit_data, 4, 1, 1, "hit direction");
    check_field(hit_data, 5, 1, 1, "hit flags");
    check_field(hit_data, 6, 2, 'h0304, "hit engine");
    check_field(hit_data, 8, 4, 'h0506_0708, "hit slot");
    check_field(hit_data, 12, 4, 'h090A_0B0C, "hit flow ID");
    check_field(hit_data, 16, 8, 'h1112_1314_1516_1718, "hit base offset");
    check_field(hit_data, 24, 8, 'h2122_2324_2526_2728, "hit timestamp");
  endtask

  initial begin
    hd_ref_automaton automaton;
    check_hashes();
    automaton = ref_case_automaton("dv/tests/cases/top_patterns.txt");
    check(automaton.patterns.size() == 5, "pattern list");
    check_image(automaton);
    check_case("dv/tests/cases/top_split.txt", automaton);
    check_case("dv/tests/cases/top_collide.txt", automaton);
    check_case("dv/tests/cases/top_reasm_cut.txt", automaton);
    check_segment_store(automaton);
    check_handshake_rules(automaton);
    check_busy_drops(automaton);
    check_parse_cases("parse_main");
    check_parse_cases("parse_mask");
    check_classes();
    check_layouts();
    if (errors == 0) begin
      $display("ref_selftest: %0d checks", checks);
      $display("RESULT: PASS ref_selftest");
    end else begin
      $display("RESULT: FAIL ref_selftest %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end
endmodule
