// =============================================================================
// tb_top_evict_insert_cell.sv: eviction of a holder made in its insert's cell
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_evict_insert_cell;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(2_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_reasm_test.svh"

  // A region of 256 chunks that evicts once more than 34 are taken. The
  // early holder keeps five frames of 1,400 payload bytes (six chunks each)
  // above a hole of 100 bytes, and every small holder one frame of 150 bytes
  // (one chunk) above a hole of 100 bytes behind 100 bytes in order.
  localparam int SEGMENT_CHUNKS = 256;
  localparam int WATERMARK = 222;
  localparam int EARLY_FRAMES = 5;
  localparam int EARLY_PAYLOAD = 1400;
  localparam int EARLY_CHUNKS = EARLY_FRAMES * 6;
  localparam int HOLE = 100;
  localparam int SMALL_IN_ORDER = 100;
  localparam int SMALL_PAYLOAD = 150;
  localparam int SMALL_HOLDERS = 8;

  int flows = 0;

  function automatic hd_ref_conn connection();
    hd_ref_pkt pkt = new();
    int number = flows++;
    pkt.src = 128'(32'h0AC0_0000 + number);
    pkt.dst = 128'(32'h0AC1_0001);
    pkt.sport = 16'(46000 + number);
    pkt.dport = 16'd443;
    connection = new(pkt, 32'h1100_0000 * (number + 1) + 32'd7, 32'h3800_0000 + 32'(number));
  endfunction

  function automatic bit [31:0] flow_of(hd_ref_conn conn);
    return ref_parse(conn.syn(), cfg).flow_id;
  endfunction

  task automatic handshake(hd_ref_conn conn);
    put(conn.syn());
    put(conn.syn_ack());
    put(conn.ack());
  endtask

  // Hole of a small holder, so that it stops holding
  task automatic fill_small(hd_ref_conn conn);
    put(conn.data_at(0, ref_filler(HOLE), SMALL_IN_ORDER));
  endtask

  task automatic run();
    string no_lines[$];
    hd_ref_conn early;
    hd_ref_conn holders[$];
    int records = 0;
    int taken = 0;

    h.reset_dut();
    h.wait_cycles(4);
    h.csr_write(REG_SEGMENT_CHUNKS, SEGMENT_CHUNKS);
    h.csr_write(REG_SEGMENT_WATERMARK, WATERMARK);
    ref_start(10);

    // Five frames above the hole right behind the ACK, so every hold comes
    // in the cell of the flow's own insert
    early = connection();
    handshake(early);
    for (int f = 0; f < EARLY_FRAMES; f++) begin
      put(early.data_at(0, ref_filler(EARLY_PAYLOAD), HOLE + EARLY_PAYLOAD * f));
    end
    wait_rx();
    h.wait_cycles(3000);

    // Small holders one at a time, until the region falls below the
    // watermark and the early holder, the largest, is the victim
    for (int s = 0; s < SMALL_HOLDERS; s++) begin
      hd_ref_conn conn = connection();
      holders.push_back(conn);
      handshake(conn);
      settle(300);
      put(conn.data_at(0, ref_filler(SMALL_IN_ORDER), 0));
      put(conn.data_at(0, ref_filler(SMALL_PAYLOAD), SMALL_IN_ORDER + HOLE));
      wait_rx();
      h.wait_cycles(500);
    end
    settle(2000);

    // The early flow goes on from the scan point that the eviction left
    put(early.data_at(0, ref_filler(EARLY_PAYLOAD), HOLE + EARLY_PAYLOAD * EARLY_FRAMES));
    foreach (holders[s]) fill_small(holders[s]);
    settle(1500);
    drain_rings();

    foreach (sb.got_events[e]) begin
      hd_event_t value = sb.got_events[e];
      if (value.hdr.kind != EVENT_EVICTION) continue;
      if (value.hdr.flow_id != flow_of(early)) begin
        sb.error($sformatf("flow %08x evicted with reason %0d, only the early holder should be",
                           value.hdr.flow_id, value.hdr.reason));
        continue;
      end
      records++;
      taken = int'(value.hdr.count);
      if (value.hdr.reason != SEG_REASON_EVICT || value.hdr.slot == '1) begin
        sb.error($sformatf("early holder evicted with reason %0d and slot %08x, expected reason %0d with its slot",
                           value.hdr.reason, value.hdr.slot, SEG_REASON_EVICT));
      end
    end
    if (records != 1 || taken != EARLY_CHUNKS) begin
      sb.error($sformatf("early holder has %0d eviction records freeing %0d chunks, expected one of %0d",
                         records, taken, EARLY_CHUNKS));
    end

    reasm_check(no_lines);
    $display("%s: %0d evictions placed by the model, %0d releases, peak %0d held chunks (model)",
             h.test, model.seg.evictions_matched, model.seg.releases, model.seg.peak_chunks);
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
