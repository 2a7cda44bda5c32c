// =============================================================================
// tb_top_drain.sv: dropped lookup on a draining cell through the ports
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_drain;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(1_500_000)))

  `include "dv/top/tests/hd_ref_test.svh"

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  localparam int FILL_PAGES = 38;
  localparam int FILL_FLOWS = 96;
  localparam int FILL_FRAMES = 51;

  // Every HBM answer takes READ_NS, so the insert that reads the key line of
  // a record with its own fingerprint answers a fixed time after that read.
  // The context reads of the fill frames take FILL_NS instead, so that the
  // fill frames hold 1,938 of the 2,048 pages while the trials run.
  localparam int READ_NS = 700;
  localparam int READ_CYCLES = 298;
  localparam int FILL_NS = 130_000;
  localparam int FILL_CYCLES = 55_000;

  // The next frame (1 page, 200 bytes scanned) and the last one (14 pages)
  // together exceed the share below 120 free pages, and the handshake's
  // three frames stay within it above 24. A kept last frame holds its pages
  // while it is scanned, so a trial waits for FREE_LOW pages.
  localparam int FREE_LOW = 80;
  localparam int FREE_HIGH = 130;
  localparam int NEXT_PAYLOAD = 200;
  localparam int LAST_PAYLOAD = 14 * PAGE_BYTES - 54;
  localparam int TRIAL_CYCLES = 3000;

  // The calibration finds the largest gap after the next frame at which
  // the page share still drops the last frame, so that the next frame's
  // return falls in the last frame's lookup. The sweep then moves the
  // insert's key-line write across that lookup, one cycle a trial, at that
  // gap and one cycle less.
  localparam int GAP_LOW = 0;
  localparam int GAP_HIGH = 400;
  localparam int CAL_DELAY = 40;
  localparam int SWEEP_LOW = 15;
  localparam int SWEEP_HIGH = 24;

  // The case as seen at the ports: the last frame dropped at the share
  // while the insert's key-line write comes this many cycles after the
  // last frame's final beat, which puts the insert's answer to the cell on
  // the last frame's lookup
  localparam int REACH_LOW = 18;
  localparam int REACH_HIGH = 21;

  // ---------------------------------------------------------------------------
  // Port watch
  // ---------------------------------------------------------------------------

  bit     [39:0] partner_record = '1;
  bit     [39:0] own_slots      [$];
  longint        partner_reads  [$];
  longint        own_writes     [$];
  longint        last_rx_cycle = 0;

  /* verilator lint_off BLKSEQ */
  always @(posedge h.clk) begin
    if (h.rst_n) begin
      if (h.m_axi_hbm_arvalid && h.m_axi_hbm_arready &&
          h.m_axi_hbm_araddr[39:7] == partner_record[39:7]) begin
        partner_reads.push_back(h.cycles);
      end
      if (h.m_axi_hbm_awvalid && h.m_axi_hbm_awready) begin
        foreach (own_slots[s]) begin
          if (h.m_axi_hbm_awaddr[39:7] == own_slots[s][39:7]) own_writes.push_back(h.cycles);
        end
      end
      if (h.s_axis_rx_tvalid && h.s_axis_rx_tready && h.s_axis_rx_tlast) begin
        last_rx_cycle = h.cycles;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // ---------------------------------------------------------------------------
  // Trials
  // ---------------------------------------------------------------------------

  typedef struct {
    int     delay;
    int     gap;
    bit     dropped;
    bit     valid;
    longint delta;
    int     last_id;
  } trial_t;

  hd_ref_conn conns  [$];
  trial_t     trials [$];
  int         next_port = 20000;
  int         void_trials = 0;

  function automatic bit [31:0] mix(int number, int salt);
    bit [31:0] value = 32'(number) * 32'h9E37_79B1 + 32'(salt) * 32'h85EB_CA6B;
    return value ^ (value >> 15);
  endfunction

  // A connection whose candidates hold a record with its fingerprint and a
  // free slot, so its insert reads that record's key line first. The record
  // is one of the fill flows that send no fill frame, so no other read or
  // write of it is open.
  bit anchor_ids[bit [31:0]];

  task automatic pick_connection(output hd_ref_conn conn, output int partner);
    partner = -1;
    while (partner < 0) begin
      hd_ref_pkt  pkt = new();
      hd_ref_desc desc;
      int         slots[4];
      bit         free_slot = 1'b0;
      pkt.src   = 128'(32'h0A40_0001);
      pkt.dst   = 128'(32'h0A41_0001);
      pkt.sport = 16'(next_port);
      pkt.dport = 16'd443;
      pkt.proto = 8'd6;
      pkt.flags = 8'h02;
      next_port++;
      desc  = ref_parse(pkt.build(), cfg);
      slots = '{2 * desc.bucket1, 2 * desc.bucket1 + 1, 2 * desc.bucket2, 2 * desc.bucket2 + 1};
      own_slots.delete();
      foreach (slots[s]) begin
        bit [511:0] line;
        h.hbm_read_line(40'(slot_addr(slots[s])), line);
        if (!line[8*KEY_VALID]) own_slots.push_back(40'(slot_addr(slots[s])));
        if (!line[8*KEY_VALID]) free_slot = 1'b1;
        else if (line[8*KEY_HASHES+44+:4] == desc.fp && anchor_ids.exists(line[8*KEY_FLOW_ID+:32]))
          partner = slots[s];
      end
      if (!free_slot || desc.bucket1 == desc.bucket2) partner = -1;
      if (partner >= 0) conn = new(pkt, mix(next_port, 1), mix(next_port, 2));
    end
  endtask

  task automatic read_counter(hd_counter_e index, output longint unsigned value);
    bit [31:0] low;
    bit [31:0] high;
    h.csr_read(CSR_COUNTERS + 12'(8 * int'(index)), low);
    h.csr_read(CSR_COUNTERS + 12'(8 * int'(index) + 4), high);
    value = {high, low};
  endtask

  task automatic free_pages(output int free);
    bit [31:0] pages;
    h.csr_read(CSR_PAGES, pages);
    free = PAGES - int'(pages[15:0]);
  endtask

  // One frame of each fill flow waits for its context, and never shares
  // its cell, so the page share never drops it
  hd_ref_pkt fill_flows[FILL_FLOWS];
  longint    fill_end = 0;

  task automatic fill_store();
    h.hbm_min_ns = FILL_NS;
    h.hbm_max_ns = FILL_NS;
    fill_end = h.cycles + longint'(FILL_CYCLES);
    for (int f = 0; f < FILL_FRAMES; f++) begin
      hd_ref_pkt pkt = fill_flows[f].clone();
      pkt.payload = ref_filler(FILL_PAGES * PAGE_BYTES - 42);
      put(pkt.build());
    end
    wait_rx();
    h.wait_cycles(300);
    h.hbm_min_ns = READ_NS;
    h.hbm_max_ns = READ_NS;
  endtask

  task automatic wait_until(ref longint events[$], input int count, input int limit);
    for (int waited = 0; events.size() < count && waited < limit; waited++) h.wait_cycles(1);
  endtask

  // One connection: handshake, then the next frame at delay cycles after
  // the insert's key-line read, and the last frame gap cycles after that
  task automatic trial(int delay, int gap, output trial_t result);
    hd_ref_conn conn;
    int partner;
    int free;
    longint unsigned drops_before;
    longint unsigned drops_after;
    pick_connection(conn, partner);
    conns.push_back(conn);
    partner_record = 40'(slot_addr(partner));
    partner_reads.delete();
    own_writes.delete();
    free_pages(free);
    for (int waited = 0; free < FREE_LOW && waited < 20_000; waited += 200) begin
      h.wait_cycles(200);
      free_pages(free);
    end
    if (free < FREE_LOW || free > FREE_HIGH) begin
      sb.error($sformatf("trial %0d starts with %0d pages free", trials.size() + 1, free));
    end
    read_counter(CNT_PAGE_LIMIT_DROPS, drops_before);

    put(conn.syn());
    put(conn.syn_ack());
    put(conn.ack());
    wait_until(partner_reads, 2, 8 * READ_CYCLES);
    if (partner_reads.size() >= 2) begin
      while (h.cycles < partner_reads[1] + longint'(delay)) h.wait_cycles(1);
    end
    put(conn.data(0, ref_filler(NEXT_PAYLOAD)));
    h.wait_cycles(gap);
    put(conn.data(0, ref_filler(LAST_PAYLOAD)));
    result.last_id = next_id - 1;
    wait_rx();
    wait_until(own_writes, 1, 8 * READ_CYCLES);
    result.valid = partner_reads.size() >= 2 && own_writes.size() > 0;
    result.delta = (own_writes.size() > 0) ? own_writes[0] - last_rx_cycle : -1000;
    h.wait_cycles(2 * READ_CYCLES);

    read_counter(CNT_PAGE_LIMIT_DROPS, drops_after);
    result.delay   = delay;
    result.gap     = gap;
    result.dropped = (drops_after != drops_before);
    if (drops_after > drops_before + 1) sb.error($sformatf("%0d frames dropped at the share in one trial",
                                               drops_after - drops_before));
    if (result.dropped) conn.client_seq -= 32'(LAST_PAYLOAD);
    trials.push_back(result);
    if (!result.valid) begin
      void_trials++;
      sb.note($sformatf("trial %0d void: %0d reads of the partner record, %0d writes of the new one",
                        trials.size(), partner_reads.size(), own_writes.size()));
    end
    sb.note($sformatf("trial %0d: delay %0d gap %0d, %s, key-line write %0d cycles after the last frame (cycle %0d)",
                      trials.size(), delay, gap, result.dropped ? "dropped" : "kept",
                      result.delta, last_rx_cycle));
  endtask

  // A trial whose handshake or insert did not read the partner record as
  // planned is run again with a new connection
  task automatic valid_trial(int delay, int gap, output trial_t result);
    for (int attempt = 0; attempt < 3; attempt++) begin
      trial(delay, gap, result);
      if (result.valid) return;
    end
    sb.error($sformatf("no valid trial at delay %0d gap %0d in three", delay, gap));
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  task automatic run();
    trial_t result;
    int gap_low = GAP_LOW;
    int gap_high = GAP_HIGH;
    longint cal_delta;
    int reached = 0;
    int checked_frames;
    int fill_drops = 0;
    h.reset_dut();
    ref_start(10);
    h.hbm_min_ns = READ_NS;
    h.hbm_max_ns = READ_NS;

    // Records of the fill flows, whose fingerprints the connections'
    // inserts meet
    for (int f = 0; f < FILL_FLOWS; f++) begin
      hd_ref_pkt pkt = new();
      pkt.src = 128'(32'h0A30_0001 + f);
      pkt.dst = 128'(32'h0A31_0001);
      pkt.sport = 16'(6000 + f);
      pkt.dport = 16'd53;
      fill_flows[f] = pkt;
      if (f >= FILL_FRAMES) anchor_ids[ref_parse(pkt.build(), cfg).flow_id] = 1'b1;
      pkt = pkt.clone();
      pkt.payload = ref_filler(20);
      put(pkt.build());
      h.wait_cycles(60);
    end
    settle(500);

    // The store is held nearly full by frames that wait for their contexts
    fill_store();

    // Gap at the edge of the share drop
    valid_trial(CAL_DELAY, gap_low, result);
    if (!result.dropped) sb.error($sformatf("last frame kept at the smallest gap %0d", gap_low));
    valid_trial(CAL_DELAY, gap_high, result);
    if (result.dropped) sb.error($sformatf("last frame dropped at the largest gap %0d", gap_high));
    while (gap_high - gap_low > 1) begin
      int gap = (gap_low + gap_high) / 2;
      valid_trial(CAL_DELAY, gap, result);
      if (result.dropped) gap_low = gap;
      else gap_high = gap;
    end
    valid_trial(CAL_DELAY, gap_low, result);
    cal_delta = result.delta;
    sb.note($sformatf("largest gap with a drop %0d, key-line write %0d cycles after the last frame",
                      gap_low, cal_delta));

    // Insert's answer moved across the last frame's lookup
    for (int gap = gap_low; gap >= gap_low - 1 && gap >= 0; gap--) begin
      for (int target = SWEEP_LOW; target <= SWEEP_HIGH; target++) begin
        int delay = CAL_DELAY + int'(cal_delta) + gap_low - gap - target;
        if (delay < 0) continue;
        if (h.cycles + longint'(TRIAL_CYCLES) > fill_end) begin
          sb.error($sformatf("the fill ends before the trial at gap %0d for %0d cycles", gap, target));
          break;
        end
        valid_trial(delay, gap, result);
        if (result.dropped && result.delta >= longint'(REACH_LOW) &&
            result.delta <= longint'(REACH_HIGH)) begin
          reached++;
        end
      end
    end
    sb.note($sformatf("%0d trials (%0d void), %0d with the last frame dropped in the window of the case",
                      trials.size(), void_trials, reached));
    if (reached == 0) sb.error("no trial dropped the last frame in the window of the case");

    // Every connection sends on and its record holds the newest context
    settle(1000, 400_000);
    foreach (conns[c]) begin
      put(conns[c].data(0, ref_filler(30)));
      put(conns[c].data(1, ref_filler(20)));
    end
    settle(1000, 400_000);
    foreach (trials[t]) if (trials[t].dropped) model.share_drops[trials[t].last_id] = 1'b1;
    begin
      bit sent[int];
      bit fill_keys[string];
      foreach (fill_flows[f]) fill_keys[ref_parse(fill_flows[f].build(), cfg).key_text] = 1'b1;
      foreach (h.tx_frames[i]) sent[h.tx_frames[i].id] = 1'b1;
      foreach (h.rx_frames[i]) begin
        if (!sent.exists(h.rx_frames[i].id) &&
            fill_keys.exists(ref_parse(h.rx_frames[i].data, cfg).key_text)) begin
          model.share_drops[h.rx_frames[i].id] = 1'b1;
          fill_drops++;
        end
      end
    end
    checked_frames = h.rx_frames.size();
    for (int i = 0; i < checked_frames; i++) void'(model.process(h.rx_frames[i]));
    check_table();

    // Teardown: one flow-end record each
    foreach (conns[c]) begin
      put(conns[c].fin(0));
      put(conns[c].fin(1));
      put(conns[c].ack(0));
    end
    settle(1000, 400_000);
    for (int i = checked_frames; i < h.rx_frames.size(); i++) void'(model.process(h.rx_frames[i]));
    ref_compare();
    foreach (conns[c]) begin
      hd_ref_desc desc = ref_parse(conns[c].ack(0), cfg);
      int ends = 0;
      foreach (sb.got_events[e]) begin
        if (sb.got_events[e].hdr.kind == EVENT_FLOW_END &&
            sb.got_events[e].hdr.flow_id == desc.flow_id) begin
          ends++;
        end
      end
      if (ends != 1) sb.error($sformatf("flow %08x: %0d flow-end records", desc.flow_id, ends));
    end
    begin
      int drops = 0;
      foreach (trials[t]) drops += int'(trials[t].dropped);
      drops += fill_drops;
      if (counters[CNT_PAGE_LIMIT_DROPS] != longint'(drops)) begin
        sb.error($sformatf("PAGE_LIMIT_DROPS %0d, %0d last frames dropped",
                           counters[CNT_PAGE_LIMIT_DROPS], drops));
      end
    end
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
