// =============================================================================
// tb_top_reasm_evict.sv: evictions at the watermark meet teardown and moves
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_reasm_evict;
  `HD_TOP_HARNESS(#(
      .MAX_CYCLES(6_000_000)
  ))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_reasm_test.svh"
  `include "dv/top/tests/hd_ret_test.svh"

  // A region of 256 chunks with a watermark of 64, so eviction starts once
  // more than 192 chunks are held. Every held frame takes one chunk.
  localparam int SEGMENT_CHUNKS = 256;
  localparam int WATERMARK = 64;
  localparam int FRAME_PAYLOAD = 200;
  localparam int FILLERS = 10;
  localparam int FILLER_FRAMES = 15;
  localparam int CROSSING = SEGMENT_CHUNKS - WATERMARK + 1;
  localparam int VICTIM_FRAMES = CROSSING - FILLERS * FILLER_FRAMES;
  localparam int REGION_RUNS = 4;
  localparam int REGION_BUCKETS = 128;
  localparam int REGION_HOLDERS = 4;
  localparam int REGION_FLOWS = 180;
  localparam int OUTSIDE_HOLDERS = 4;
  localparam int GAP = 30;
  localparam longint RETAIN_PAGES_RESET = 64'd1 << 20;

  hd_ref_conn victim;
  hd_ref_conn fillers[FILLERS];
  hd_ref_conn region_holders[REGION_HOLDERS];
  hd_ref_conn outside_holders[OUTSIDE_HOLDERS];
  int udp_salt = 0;

  function automatic hd_ref_conn connection(int number, int sport);
    hd_ref_pkt pkt = new();
    pkt.src = 128'(32'h0A90_0000 + number);
    pkt.dst = 128'(32'h0A91_0001);
    pkt.sport = 16'(sport);
    pkt.dport = 16'd443;
    connection = new(pkt, 32'hFFFF_F000 + 32'(4099 * number), 32'h3300_0000 + 32'(number));
  endfunction

  // A connection whose buckets both lie in the region
  function automatic hd_ref_conn region_connection(int number);
    for (int sport = 1024; sport < 65536; sport++) begin
      hd_ref_conn conn = connection(number, sport);
      hd_ref_desc desc = ref_parse(conn.syn(), cfg);
      if (desc.bucket1 < REGION_BUCKETS && desc.bucket2 < REGION_BUCKETS &&
          desc.bucket1 != desc.bucket2) begin
        return connection(number, sport);
      end
    end
    return null;
  endfunction

  function automatic bytes_t region_udp();
    forever begin
      hd_ref_pkt pkt = new();
      bytes_t frame;
      hd_ref_desc desc;
      pkt.src = 128'(32'h0A92_0000 + udp_salt);
      pkt.dst = 128'(32'h0A93_0007);
      pkt.sport = 16'(7000 + udp_salt % 50000);
      pkt.dport = 16'd53;
      pkt.payload = ref_filler(20);
      frame = pkt.build();
      desc = ref_parse(frame, cfg);
      udp_salt++;
      if (desc.bucket1 < REGION_BUCKETS && desc.bucket2 < REGION_BUCKETS &&
          desc.bucket1 != desc.bucket2) begin
        return frame;
      end
    end
  endfunction

  // Runs of count contiguous frames, one every spacing bytes from first
  function automatic void runs_of(ref bytes_t queue[$], input hd_ref_conn conn,
                                  input bit from_server, input int runs, input int count,
                                  input int first, input int spacing);
    for (int r = 0; r < runs; r++) begin
      for (int f = 0; f < count; f++) begin
        queue.push_back(conn.data_at(from_server, ref_filler(FRAME_PAYLOAD),
                                     first + r * spacing + f * FRAME_PAYLOAD));
      end
    end
  endfunction

  // One frame of each flow in turn, GAP cycles apart, so that no flow
  // meets its cell's reference cap; after the frame that takes the held
  // chunks to crossing, the frame cross_frame is sent
  task automatic round_robin(bytes_t queues[$][$], bit held[$], int crossing, bytes_t cross_frame);
    int total = 0;
    bit any = 1'b1;
    while (any) begin
      any = 1'b0;
      foreach (queues[q]) begin
        if (queues[q].size() == 0) continue;
        any = 1'b1;
        put(queues[q].pop_front());
        if (held[q]) total++;
        if (total == crossing && cross_frame.size() != 0) put(cross_frame);
        h.wait_cycles(GAP);
      end
    end
  endtask

  task automatic handshake(hd_ref_conn conn);
    put(conn.syn());
    put(conn.syn_ack());
    put(conn.ack());
  endtask

  task automatic run();
    string no_lines[$];
    int per_flow[bit [31:0]];
    int evictions = 0;

    h.reset_dut();
    h.wait_cycles(4);
    h.csr_write(REG_SEGMENT_CHUNKS, SEGMENT_CHUNKS);
    h.csr_write(REG_SEGMENT_WATERMARK, WATERMARK);
    ref_start(10);

    // The retained copy runs at its reset settings. An evicted flow's span
    // starts again at the scan point that the eviction left, so a fill below
    // it is stripped.
    model.retain = retain_model(RETAIN_WINDOW_MAX, RETAIN_PAGES_RESET);

    // Teardown meeting an eviction: the fillers offer 15 chunks each and the
    // victim 43 in five runs of both directions, and the victim's RST at its
    // scan point follows its last frame, which takes the region past the
    // watermark. Whether the RST's release or the eviction task reaches the
    // victim first depends on timing, so either gives its one record.
    victim = connection(0, 20000);
    handshake(victim);
    foreach (fillers[f]) begin
      fillers[f] = connection(1 + f, 20001 + f);
      handshake(fillers[f]);
    end
    model.seg.teardown_races[ref_parse(victim.syn(), cfg).flow_id] = 1'b1;
    begin
      bytes_t queues[$][$];
      bit held[$];
      bytes_t queue[$];
      runs_of(queue, victim, 0, 4, 10, 1000, 3000);
      runs_of(queue, victim, 1, 1, VICTIM_FRAMES - 40, 1000, 0);
      queues.push_back(queue);
      held.push_back(1'b1);
      foreach (fillers[f]) begin
        queue.delete();
        runs_of(queue, fillers[f], 0, 1, FILLER_FRAMES, 500, 0);
        queues.push_back(queue);
        held.push_back(1'b1);
      end
      round_robin(queues, held, CROSSING, victim.rst(0));
    end
    wait_rx();
    h.wait_cycles(3000);
    foreach (fillers[f]) begin
      bytes_t fill = ref_filler(500);
      foreach (automaton.patterns[0][i]) fill[480+i] = automaton.patterns[0][i];
      put(fillers[f].data_at(0, fill, 0));
    end
    wait_rx();
    h.wait_cycles(3000);

    // Relocation beside an eviction: holders whose buckets lie in a region
    // of 128 buckets, new UDP flows that fill the region to 0.72 of its
    // slots, so inserts move flows, and holders outside that take the store
    // past the watermark meanwhile
    foreach (region_holders[r]) begin
      region_holders[r] = region_connection(100 + r);
      if (region_holders[r] == null) begin
        sb.error("no connection found in the region");
        ref_finish();
        return;
      end
      handshake(region_holders[r]);
    end
    foreach (outside_holders[o]) begin
      outside_holders[o] = connection(200 + o, 21000 + o);
      handshake(outside_holders[o]);
    end
    wait_rx();
    h.wait_cycles(2000);

    // The first crossing: three runs of each region holder and the outside
    // holders offer 200 chunks beside half the UDP flows, and the largest
    // region holder is evicted. Every held chunk stays below the segment
    // write share even before the victim's chunks are freed.
    begin
      bytes_t queues[$][$];
      bit held[$];
      bytes_t queue[$];
      bytes_t none;
      foreach (region_holders[r]) begin
        queue.delete();
        runs_of(queue, region_holders[r], 0, REGION_RUNS - 1, 10, 600, 2400);
        queues.push_back(queue);
        held.push_back(1'b1);
      end
      foreach (outside_holders[o]) begin
        queue.delete();
        runs_of(queue, outside_holders[o], 0, 2, 10, 400, 2400);
        queues.push_back(queue);
        held.push_back(1'b1);
      end
      queue.delete();
      for (int u = 0; u < REGION_FLOWS / 2; u++) queue.push_back(region_udp());
      queues.push_back(queue);
      held.push_back(1'b0);
      round_robin(queues, held, -1, none);
    end

    // The second crossing, once the first victim is drained: the last run
    // of every region holder, the first victim's held again above the scan
    // point that its eviction left, beside the other UDP flows
    settle(2000);
    begin
      bytes_t queues[$][$];
      bit held[$];
      bytes_t queue[$];
      bytes_t none;
      foreach (region_holders[r]) begin
        queue.delete();
        runs_of(queue, region_holders[r], 0, 1, 10, 600 + (REGION_RUNS - 1) * 2400, 0);
        queues.push_back(queue);
        held.push_back(1'b1);
      end
      queue.delete();
      for (int u = REGION_FLOWS / 2; u < REGION_FLOWS; u++) queue.push_back(region_udp());
      queues.push_back(queue);
      held.push_back(1'b0);
      round_robin(queues, held, -1, none);
    end
    wait_rx();
    h.wait_cycles(3000);
    foreach (region_holders[r]) put(region_holders[r].data_at(0, ref_filler(600), 0));
    foreach (outside_holders[o]) put(outside_holders[o].data_at(0, ref_filler(400), 0));

    settle(2000);
    reasm_check(no_lines);
    check_retain_counters();
    foreach (model.retain.errors[i]) sb.error({"model: ", model.retain.errors[i]});
    foreach (sb.got_events[e]) begin
      if (sb.got_events[e].hdr.kind != EVENT_EVICTION) continue;
      evictions++;
      per_flow[sb.got_events[e].hdr.flow_id]++;
    end
    foreach (per_flow[id]) begin
      if (per_flow[id] != 1) sb.error($sformatf("flow %08x: %0d eviction records", id, per_flow[id]));
    end
    begin
      bit [31:0] victim_id = ref_parse(victim.syn(), cfg).flow_id;
      if (!per_flow.exists(victim_id)) sb.error("no eviction record of the victim");
    end
    $display("%s: %0d eviction records, %0d at the watermark, %0d releases, peak %0d held chunks (model), INSERTS %0d, TABLE_FULL %0d",
             h.test, evictions, model.seg.evictions_matched, model.seg.releases,
             model.seg.peak_chunks, counters[CNT_INSERTS], counters[CNT_TABLE_FULL]);
    if (model.seg.evictions_matched < 2) sb.error("fewer than two evictions at the watermark");
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
