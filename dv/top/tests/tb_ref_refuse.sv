// =============================================================================
// tb_ref_refuse.sv: refused inserts found from output, planted faults
// =============================================================================

`timescale 1ns / 1ps

module tb_ref_refuse;
  import hd_pkg::*;
  import hd_tb_pkg::*;
  import hd_ref_pkg::*;

  localparam string PATTERN_FILE = "dv/tests/cases/top_patterns.txt";
  localparam int UDP_FLOWS = 6;
  localparam int TCP_FLOWS = 3;

  hd_ref_cfg cfg;
  hd_ref_automaton automaton;
  hd_frame rx[$];
  int failures = 0;

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  function automatic void add(bytes_t data);
    hd_frame frame = make_frame(data, rx.size());
    frame.ts = 10_000 + 64'(rx.size()) * 1_500;
    rx.push_back(frame);
  endfunction

  function automatic bytes_t with_literal(int length);
    bytes_t data = ref_filler(length);
    bytes_t literal = automaton.patterns[0];
    foreach (literal[i]) data[3+i] = literal[i];
    return data;
  endfunction

  // ---------------------------------------------------------------------------
  // Output of a block that refused the planned inserts
  // ---------------------------------------------------------------------------

  class hd_seen;
    hd_frame          tx      [       $];
    hd_ref_block      blocks  [       $];
    hd_event_t        events  [       $];
    hd_ref_table_view view;
    longint unsigned  counters[REF_COUNTERS];

    function new(hd_ref_model truth);
      hd_ref_expect sent[$];
      view = new();
      foreach (truth.expects[i]) begin
        if (truth.expects[i].send && !truth.expects[i].held) sent.push_back(truth.expects[i]);
      end
      sent.sort() with (item.order);
      foreach (sent[i]) begin
        hd_frame frame = make_frame(sent[i].data, sent[i].id);
        frame.mirror = sent[i].mirror;
        tx.push_back(frame);
      end
      blocks = truth.blocks;
      events = truth.events;
      foreach (truth.flows[k]) begin
        hd_ref_flow flow = truth.flows[k];
        string key = flow.desc.key_text;
        if (flow.unchecked) continue;
        if (!view.copies.exists(key)) view.copies[key] = 0;
        if (!flow.record) continue;
        view.copies[key]++;
        view.key_line[key]   = flow.key_line();
        view.state_line[key] = flow.state_line();
      end
      counters = truth.counters;
      counters[CNT_CELL_MISSES] = counters[CNT_LOOKUPS];
      counters[CNT_INSERTS] = truth.live_records();
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Judgement
  // ---------------------------------------------------------------------------

  // Differences are printed only where none is expected
  function automatic int judge(string name, hd_ref_model proto, hd_seen seen, int reports);
    hd_ref_refusals refusals;
    hd_ref_model found;
    hd_ref_scoreboard sb = new(name);
    sb.max_reports = reports;
    refusals = new(rx, seen.tx, seen.blocks, seen.events, seen.view, cfg);
    found = refusals.decide(proto, seen.counters[CNT_REFUSED_INSERTS]);
    sb.got_blocks = seen.blocks;
    sb.got_events = seen.events;
    sb.check_egress(found, seen.tx);
    sb.check_hits(found);
    sb.check_events(found);
    sb.check_counters(found, seen.counters);
    foreach (found.flows[k]) begin
      hd_ref_flow flow = found.flows[k];
      string key = flow.desc.key_text;
      int copies = seen.view.copies.exists(key) ? seen.view.copies[key] : 0;
      if (flow.unchecked) continue;
      if (copies != (flow.record ? 1 : 0)) begin
        sb.error($sformatf("flow %08x: %0d records", flow.desc.flow_id, copies));
      end else if (flow.record) begin
        sb.check_record(flow, seen.view.key_line[key], seen.view.state_line[key], 0);
      end
    end
    $display("ref_refuse: %s: %0d refusals taken, %0d differences", name, found.refusals,
             sb.errors);
    return sb.errors;
  endfunction

  function automatic void expect_clean(string name, hd_ref_model proto, hd_seen seen);
    if (judge(name, proto, seen, 20) != 0) begin
      $display("ERROR ref_refuse: %s: differences left", name);
      failures++;
    end
  endfunction

  function automatic void expect_failure(string name, hd_ref_model proto, hd_seen seen);
    if (judge(name, proto, seen, 0) == 0) begin
      $display("ERROR ref_refuse: %s: planted fault passed", name);
      failures++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  task automatic run();
    hd_ref_model proto;
    hd_ref_model truth;
    hd_seen seen;
    bit plan[int];
    bit [31:0] refused_udp;
    int traceless;

    cfg = new();
    automaton = ref_case_automaton(PATTERN_FILE);
    proto = new(cfg, automaton);

    // UDP flows of three frames with a literal in the last two. Flow 0 is
    // refused once, flow 2 after its last frame, and flow 3 twice.
    for (int f = 0; f < UDP_FLOWS; f++) begin
      hd_ref_pkt ends = new();
      ends.src   = 128'(32'h0A00_0100 + f);
      ends.dst   = 128'(32'h0A00_0200);
      ends.sport = 16'(4000 + f);
      ends.dport = 16'd53;
      for (int n = 0; n < 3; n++) begin
        hd_ref_pkt pkt = (n == 1) ? ends.reply() : ends.clone();
        pkt.payload = (n == 0) ? ref_filler(20) : with_literal(30);
        add(pkt.build());
        if ((f == 0 || f == 3) && n == 0) plan[rx.size()-1] = 1'b1;
        if ((f == 2 || f == 3) && n == 2) plan[rx.size()-1] = 1'b1;
      end
      if (f == 2) refused_udp = ref_parse(rx[$].data, cfg).flow_id;
    end

    // TCP connections: refused at their handshake's write-back, so that
    // the parked context drops a segment above its scan point, refused
    // while holding a segment, and not refused (refused after its last
    // frame in the second run, which leaves no trace)
    for (int c = 0; c < TCP_FLOWS; c++) begin
      hd_ref_pkt  ends = new();
      hd_ref_conn conn;
      ends.src = 128'(32'h0A00_0300 + c);
      ends.dst = 128'(32'h0A00_0400);
      ends.sport = 16'(5000 + c);
      ends.dport = 16'd80;
      conn = new(ends, 32'hFFFF_FF00 + 32'(c), 32'h0100_0000);
      add(conn.syn());
      add(conn.syn_ack());
      add(conn.ack());
      if (c == 0) plan[rx.size()-1] = 1'b1;
      add(conn.data_at(0, with_literal(40), 100));
      if (c == 1) plan[rx.size()-1] = 1'b1;
      add(conn.data(0, with_literal(100)));
      add(conn.data(1, with_literal(50)));
      if (c == 2) traceless = rx.size() - 1;
    end

    truth = proto.spawn();
    truth.refused_after = plan;
    foreach (rx[i]) void'(truth.process(rx[i]));
    truth.seg.finish(truth);
    if (truth.refusals != plan.size() || truth.refusal_errors.size() != 0 ||
        truth.counters[INDEX_PARKED_DROPS] != 1) begin
      $display("ERROR ref_refuse: %0d of %0d planned refusals applied, %0d parked drops",
               truth.refusals, plan.size(), truth.counters[INDEX_PARKED_DROPS]);
      failures++;
    end

    seen = new(truth);
    expect_clean("as refused", proto, seen);

    seen = new(truth);
    seen.counters[CNT_REFUSED_INSERTS]++;
    expect_failure("REFUSED_INSERTS one too high", proto, seen);

    seen = new(truth);
    seen.counters[CNT_REFUSED_INSERTS] = 0;
    expect_failure("REFUSED_INSERTS 0", proto, seen);

    seen = new(truth);
    begin
      hd_ref_block moved = new();
      moved.flow_id = seen.blocks[0].flow_id;
      moved.dir = seen.blocks[0].dir;
      moved.ts = seen.blocks[0].ts;
      moved.base = seen.blocks[0].base + 1;
      moved.pattern = seen.blocks[0].pattern;
      moved.offset = seen.blocks[0].offset;
      seen.blocks[0] = moved;
    end
    expect_failure("hit block base offset one too high", proto, seen);

    seen = new(truth);
    begin
      hd_event_t full = '0;
      full.hdr.kind = EVENT_TABLE_FULL;
      full.hdr.flow_id = refused_udp;
      seen.events.push_back(full);
    end
    expect_failure("table-full record of a refused flow", proto, seen);

    seen = new(truth);
    foreach (seen.events[i]) begin
      if (seen.events[i].hdr.kind == EVENT_EVICTION) begin
        seen.events.delete(i);
        break;
      end
    end
    expect_failure("eviction record missing", proto, seen);

    seen = new(truth);
    seen.counters[INDEX_PARKED_DROPS] = 0;
    expect_failure("PARKED_DROPS 0", proto, seen);

    // A parked context that drops and holds nothing leaves only the count,
    // which the model takes only where it leaves such refusals open
    plan[traceless] = 1'b1;
    truth = proto.spawn();
    truth.refused_after = plan;
    foreach (rx[i]) void'(truth.process(rx[i]));
    truth.seg.finish(truth);
    seen = new(truth);
    expect_failure("refusal after the last frame, not left open", proto, seen);
    proto.traceless_open = 1'b1;
    seen = new(truth);
    expect_clean("refusal after the last frame, left open", proto, seen);
    seen = new(truth);
    seen.counters[CNT_REFUSED_INSERTS]++;
    expect_failure("REFUSED_INSERTS above the open refusals", proto, seen);

    if (failures == 0) $display("RESULT: PASS ref_refuse");
    else $display("RESULT: FAIL ref_refuse %0d errors", failures);
    $finish;
  endtask

  initial run();
endmodule
