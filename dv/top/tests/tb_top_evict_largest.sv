// =============================================================================
// tb_top_evict_largest.sv: eviction victims chosen by exact chunk count
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_evict_largest;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(3_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_reasm_test.svh"

  // A region of 512 chunks. Every held frame of 450 payload bytes takes
  // two chunks, and every holder keeps one run above a hole of 1,000 bytes.
  localparam int SEGMENT_CHUNKS = 512;
  localparam int WATERMARK = 200;
  localparam int RAISED_WATERMARK = 400;
  localparam int FRAME_PAYLOAD = 450;
  localparam int HOLE = 1000;
  localparam int GAP = 30;

  int flows = 0;

  function automatic hd_ref_conn connection();
    hd_ref_pkt pkt = new();
    int number = flows++;
    pkt.src = 128'(32'h0AB0_0000 + number);
    pkt.dst = 128'(32'h0AB1_0001);
    pkt.sport = 16'(45000 + number);
    pkt.dport = 16'd443;
    connection = new(pkt, 32'h1000_0000 * (number + 1) + 32'd11, 32'h2800_0000 + 32'(number));
  endfunction

  task automatic handshake(hd_ref_conn conn);
    put(conn.syn());
    put(conn.syn_ack());
    put(conn.ack());
  endtask

  function automatic bit [31:0] flow_of(hd_ref_conn conn);
    return ref_parse(conn.syn(), cfg).flow_id;
  endfunction

  // Frames first to first + count - 1 of a run, one every GAP cycles
  task automatic hold_frames(hd_ref_conn conn, int first, int count);
    for (int f = first; f < first + count; f++) begin
      put(conn.data_at(0, ref_filler(FRAME_PAYLOAD), HOLE + FRAME_PAYLOAD * f));
      h.wait_cycles(GAP);
    end
  endtask

  // An evicted flow's scan point has passed the hole, so only the holders
  // that must stay are filled
  task automatic fill(hd_ref_conn conn);
    bytes_t data = ref_filler(HOLE);
    bytes_t literal = automaton.patterns[3];
    foreach (literal[k]) data[HOLE-8+k] = literal[k];
    put(conn.data_at(0, data, 0));
    h.wait_cycles(GAP);
  endtask

  // Eviction records written since index from, by flow, with their count
  // field and reason
  function automatic void evictions_since(int from, ref int count[bit [31:0]],
                                          ref int chunks[bit [31:0]], ref int reason[bit [31:0]]);
    count.delete();
    chunks.delete();
    reason.delete();
    for (int e = from; e < sb.got_events.size(); e++) begin
      hd_event_t value = sb.got_events[e];
      if (value.hdr.kind != EVENT_EVICTION) continue;
      count[value.hdr.flow_id]++;
      chunks[value.hdr.flow_id] = int'(value.hdr.count);
      reason[value.hdr.flow_id] = int'(value.hdr.reason);
    end
  endfunction

  function automatic void expect_victims(string what, int count[bit [31:0]], int chunks[bit [31:0]],
                                         int reason[bit [31:0]], bit [31:0] victims[$],
                                         int sizes[$]);
    foreach (victims[v]) begin
      if (!count.exists(victims[v])) begin
        sb.error($sformatf("%s: flow %08x with %0d chunks not evicted", what, victims[v], sizes[v]));
      end else if (count[victims[v]] != 1 || chunks[victims[v]] != sizes[v] ||
                   reason[victims[v]] != SEG_REASON_EVICT) begin
        sb.error($sformatf("%s: flow %08x has %0d records, count %0d, reason %0d, expected one of %0d",
                           what, victims[v], count[victims[v]], chunks[victims[v]],
                           reason[victims[v]], sizes[v]));
      end
    end
    foreach (count[id]) begin
      bit named = 1'b0;
      foreach (victims[v]) if (victims[v] == id) named = 1'b1;
      if (!named) begin
        sb.error($sformatf("%s: flow %08x evicted (%0d chunks, reason %0d)", what, id, chunks[id],
                           reason[id]));
      end
    end
  endfunction

  task automatic run();
    string no_lines[$];
    hd_ref_conn middle, largest, smallest, pusher;
    hd_ref_conn first, second, third, trigger;
    hd_ref_conn early, nudge;
    int count[bit [31:0]];
    int chunks[bit [31:0]];
    int reason[bit [31:0]];
    int events_before;

    h.reset_dut();
    h.wait_cycles(4);
    h.csr_write(REG_SEGMENT_CHUNKS, SEGMENT_CHUNKS);
    h.csr_write(REG_SEGMENT_WATERMARK, WATERMARK);
    ref_start(10);

    // One victim. Holders of 100, 120 and 70 chunks enter the class of 64
    // to 127 in that order, so the largest is neither its first nor its
    // last entry. They leave 222 free, and the pusher's 12th frame takes
    // the region below the watermark.
    middle = connection();
    largest = connection();
    smallest = connection();
    pusher = connection();
    handshake(middle);
    handshake(largest);
    handshake(smallest);
    handshake(pusher);

    // Inserts done before the holds, so that every holder entry has a slot
    settle(500);
    hold_frames(middle, 0, 50);
    hold_frames(largest, 0, 60);
    hold_frames(smallest, 0, 35);
    wait_rx();
    h.wait_cycles(2000);
    hold_frames(pusher, 0, 12);
    wait_rx();
    h.wait_cycles(3000);
    fill(middle);
    fill(smallest);
    fill(pusher);
    settle(1500);
    drain_rings();
    evictions_since(0, count, chunks, reason);
    expect_victims("one victim", count, chunks, reason, '{flow_of(largest)}, '{120});
    events_before = sb.got_events.size();

    // Several victims. Holders of 120, 70 and 100 chunks leave 222 free;
    // the watermark then rises to 400, a deficit of 178 that only the two
    // largest holders cover, and one more frame is held.
    first = connection();
    second = connection();
    third = connection();
    trigger = connection();
    handshake(first);
    handshake(second);
    handshake(third);
    handshake(trigger);
    settle(500);
    hold_frames(first, 0, 60);
    hold_frames(second, 0, 35);
    hold_frames(third, 0, 50);
    wait_rx();
    h.wait_cycles(2000);
    h.csr_write(REG_SEGMENT_WATERMARK, RAISED_WATERMARK);
    h.wait_cycles(500);
    hold_frames(trigger, 0, 1);
    wait_rx();
    h.wait_cycles(3000);
    fill(second);
    fill(trigger);
    settle(1500);
    drain_rings();
    evictions_since(events_before, count, chunks, reason);
    expect_victims("two victims", count, chunks, reason, '{flow_of(first), flow_of(third)},
                   '{120, 100});
    events_before = sb.got_events.size();

    // A holder whose first segment comes in the cell of its own insert:
    // 300 chunks held from right after the handshake, then a small holder
    // crosses the watermark of 200 again, and the early holder must be
    // evicted with its frames delivered
    h.csr_write(REG_SEGMENT_WATERMARK, WATERMARK);
    early = connection();
    nudge = connection();
    handshake(nudge);
    settle(500);
    handshake(early);
    hold_frames(early, 0, 150);
    wait_rx();
    h.wait_cycles(2000);
    hold_frames(nudge, 0, 7);
    wait_rx();
    h.wait_cycles(3000);
    fill(nudge);
    settle(1500);
    drain_rings();
    evictions_since(events_before, count, chunks, reason);
    expect_victims("early holder", count, chunks, reason, '{flow_of(early)}, '{300});

    reasm_check(no_lines);
    $display("%s: %0d evictions placed by the model, %0d releases, peak %0d held chunks (model)",
             h.test, model.seg.evictions_matched, model.seg.releases, model.seg.peak_chunks);
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
