// =============================================================================
// tb_top_parked_release.sv: refused holders and retries without a place
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_parked_release;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(4_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_refuse_test.svh"
  `include "dv/top/tests/hd_ret_test.svh"

  // Holders' final ACKs and held segments arrive with the HBM port closed,
  // so their inserts back up and the later ones are refused. Both buckets
  // of each target lie in a region of the table that UDP flows have
  // filled, so a target finds no place, at its first insert or at the retry
  // after a refusal.
  localparam int HOLDERS = 48;
  localparam int TARGETS = 4;
  localparam int REGION_BUCKETS = 64;
  localparam int REGION_FLOWS = 192;
  localparam int QUEUE_FLOWS = 64;
  localparam int CLOSED_CYCLES = 4000;
  localparam int FILL_ROUNDS = 12;

  // A store of 255 usable pages. After the targets' spans are released the
  // probe connections take every one of them: 127 spans of two pages (the
  // stream starts 6 bytes below a page end) and one of a single page.
  localparam int RETAIN_STORE_PAGES = 256;
  localparam int PROBES = 128;
  localparam int PROBE_PAYLOAD = 20;

  hd_ref_conn holders[HOLDERS];
  hd_ref_conn targets[TARGETS];
  bytes_t     streams[HOLDERS];
  int         salt = 0;

  // ---------------------------------------------------------------------------
  // Flows placed in or out of the region
  // ---------------------------------------------------------------------------

  function automatic bit in_region(bytes_t frame, bit both);
    hd_ref_desc desc = ref_parse(frame, cfg);
    if (both) return desc.bucket1 < REGION_BUCKETS && desc.bucket2 < REGION_BUCKETS &&
        desc.bucket1 != desc.bucket2;
    return desc.bucket1 < REGION_BUCKETS || desc.bucket2 < REGION_BUCKETS;
  endfunction

  function automatic hd_ref_conn connection(bit [31:0] src, bit [31:0] isn, bit region);
    forever begin
      hd_ref_pkt pkt = new();
      hd_ref_conn conn;
      pkt.src = 128'(src);
      pkt.dst = 128'(32'hAC18_0002);
      pkt.sport = 16'(2000 + salt % 60000);
      pkt.dport = 16'd443;
      salt++;
      conn = new(pkt, isn, 32'h6100_0000 + 32'(salt));
      if (in_region(conn.syn(), 1'b1) == region && (region || !in_region(conn.syn(), 1'b0))) begin
        return conn;
      end
    end
  endfunction

  function automatic bytes_t outside_udp();
    forever begin
      hd_ref_pkt pkt = new();
      bytes_t frame;
      pkt.src = 128'(32'h0A5C_0000 + salt);
      pkt.dst = 128'(32'h0A5D_0007);
      pkt.sport = 16'(5000 + salt % 50000);
      pkt.dport = 16'd53;
      pkt.payload = ref_filler(20);
      frame = pkt.build();
      salt++;
      if (!in_region(frame, 1'b0)) return frame;
    end
  endfunction

  function automatic bytes_t region_udp();
    forever begin
      hd_ref_pkt pkt = new();
      bytes_t frame;
      pkt.src = 128'(32'h0A5A_0000 + salt);
      pkt.dst = 128'(32'h0A5B_0007);
      pkt.sport = 16'(5000 + salt % 50000);
      pkt.dport = 16'd53;
      pkt.payload = ref_filler(20);
      frame = pkt.build();
      salt++;
      if (in_region(frame, 1'b1)) return frame;
    end
  endfunction

  // Slots of the region without a valid key line. A target whose four
  // candidates are taken can still be placed by relocation moves while any
  // slot of the region is free, because every flow there has both buckets
  // in the region.
  task automatic free_region_slots(output int free);
    free = 0;
    for (int slot = 0; slot < 2 * REGION_BUCKETS; slot++) begin
      bit [511:0] line;
      h.hbm_read_line(40'(slot_addr(slot)), line);
      if (!line[8*KEY_VALID]) free++;
    end
  endtask

  function automatic bytes_t slice(bytes_t data, int first, int count);
    bytes_t part;
    for (int i = 0; i < count; i++) part.push_back(data[first+i]);
    return part;
  endfunction

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  task automatic run();
    hd_ref_conn probes[PROBES];
    int table_full[bit [31:0]];
    int evictions[bit [31:0]];
    int refused_holders = 0;
    int free = 0;

    h.reset_dut();
    retain_setup(RETAIN_WINDOW_MAX, RETAIN_STORE_PAGES, 0);
    ref_start(10);
    model.retain = retain_model(RETAIN_WINDOW_MAX, RETAIN_STORE_PAGES);
    model.traceless_open = 1'b1;
    model.seg.refusals_open = 1'b1;

    // Handshakes up to the SYN-ACK, which keep their contexts on chip
    foreach (holders[c]) begin
      holders[c] = connection(32'h0B90_0000 + 32'(c), 32'h4400_0000 * (c + 1), 1'b0);
      streams[c] = ref_filler(300);
      foreach (automaton.patterns[3][i]) streams[c][120+i] = automaton.patterns[3][i];
      put(holders[c].syn());
      put(holders[c].syn_ack());
    end
    // Whether a target's insert is refused before it finds no place depends
    // on the insert queue's timing, and the output shows the same either
    // way, so its refusal and its retry's lookup are left open
    foreach (targets[t]) begin
      targets[t] = connection(32'h0B91_0000 + 32'(t), 32'h5500_0000 * (t + 1), 1'b1);
      model.full_at_retry[ref_parse(targets[t].syn(), cfg).key_text] = 1'b1;
      put(targets[t].syn());
      put(targets[t].syn_ack());
    end
    settle(1000);

    // The region filled by UDP flows until none of its slots is free
    for (int round = 0; round < FILL_ROUNDS; round++) begin
      repeat (round == 0 ? REGION_FLOWS : REGION_FLOWS / 4) put(region_udp());
      settle(1000);
      free_region_slots(free);
      sb.note($sformatf("%0d of %0d region slots free after fill round %0d", free,
                        2 * REGION_BUCKETS, round));
      if (free == 0) break;
    end
    if (free != 0) sb.error($sformatf("%0d region slots still free after %0d fill rounds", free,
                                      FILL_ROUNDS));

    // Final ACKs and held segments with the write port closed, behind new
    // UDP flows out of the region that fill the insert queue. Each holder
    // holds [100, 150) and each target [200, 250), which the refusal reads
    // back into its retained span. No in-order byte is sent here, because
    // an append would keep its lane, and with it the insert, until the port
    // opens. The targets come amid the holders, where inserts are refused
    // before ingress stalls.
    h.hbm_ready_pct = 0;
    h.rx_line_rate = 1'b1;
    repeat (QUEUE_FLOWS) put(outside_udp());
    foreach (holders[c]) begin
      put(holders[c].ack());
      put(holders[c].data_at(0, slice(streams[c], 100, 50), 100));
      if (c == HOLDERS / 2) begin
        foreach (targets[t]) begin
          put(targets[t].ack());
          put(targets[t].data_at(0, ref_filler(50), 200));
        end
      end
    end
    h.wait_cycles(CLOSED_CYCLES);
    h.hbm_ready_pct = 100;
    wait_rx(200_000);
    h.rx_line_rate = 1'b0;

    // Retries of the parked contexts, then the holders' streams and the
    // server's acknowledgement of all of them, which empties every span
    h.wait_cycles(6000);
    foreach (holders[c]) begin
      h.wait_cycles(30);
      put(holders[c].data_at(0, slice(streams[c], 0, 100), 0));
      put(holders[c].data_at(0, slice(streams[c], 150, 150), 150));
      put(holders[c].segment(1, 8'h10, '{}, holders[c].server_seq, holders[c].client_isn + 301));
    end
    settle(1000);

    // Probe of the retained store, out of the region
    foreach (probes[p]) begin
      bit [31:0] isn = 32'h0070_0000 + 32'(p) * 32'h0001_0000 + ((p < PROBES - 1) ? 32'd4089 : 32'd4095);
      probes[p] = connection(32'h0B92_0000 + 32'(p), isn, 1'b0);
      put(probes[p].syn());
      put(probes[p].syn_ack());
      put(probes[p].ack());
      put(probes[p].data_at(0, ref_filler(PROBE_PAYLOAD), 0));
    end
    settle(1000);

    drain_rings();
    refusal_run_model();
    ref_compare();
    check_retain_counters();

    // One table-full record and one eviction record for each target, at
    // most one eviction record for any flow
    foreach (sb.got_events[e]) begin
      hd_event_t value = sb.got_events[e];
      if (value.hdr.kind == EVENT_TABLE_FULL) table_full[value.hdr.flow_id]++;
      if (value.hdr.kind == EVENT_EVICTION) evictions[value.hdr.flow_id]++;
    end
    foreach (evictions[id]) begin
      if (evictions[id] != 1) sb.error($sformatf("flow %08x: %0d eviction records", id, evictions[id]));
    end
    foreach (targets[t]) begin
      bit [31:0] id = ref_parse(targets[t].syn(), cfg).flow_id;
      int fulls = table_full.exists(id) ? table_full[id] : 0;
      if (fulls != 1 || !evictions.exists(id)) begin
        sb.error($sformatf("target %0d (flow %08x): %0d table-full records, %0d eviction records",
                           t, id, fulls, evictions.exists(id) ? evictions[id] : 0));
      end
    end
    foreach (holders[c]) begin
      if (evictions.exists(ref_parse(holders[c].syn(), cfg).flow_id)) refused_holders++;
    end
    $display("%s: REFUSED_INSERTS %0d, TABLE_FULL %0d, %0d holders refused, RETAIN_FULL_DROPS %0d, model pages in use %0d",
             h.test, counters[CNT_REFUSED_INSERTS], counters[CNT_TABLE_FULL], refused_holders,
             retain_counters[INDEX_RETAIN_FULL_DROPS-INDEX_RETAIN_WINDOW_DROPS],
             model.retain.pages_used);
    if (refused_holders == 0) sb.error("no holder was refused");
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
