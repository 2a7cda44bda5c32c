// =============================================================================
// tb_top_expiry_race.sv: expiry against packets and relocations
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_expiry_race;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(4_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_refuse_test.svh"

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  localparam int unsigned TICK = 256;
  localparam int unsigned RACE_UNITS = 10;
  localparam longint unsigned RACE_NS = 1024 * RACE_UNITS;
  localparam int unsigned MOVE_UNITS = 15;
  localparam longint unsigned SLACK_NS = 3000;
  localparam real CYCLE_NS = 2.353;

  // Sweep of the racing packet: rounds of flows, one cycle apart, after the
  // expiry task's read of the key line; then a round placed by the deadline
  // alone
  localparam int ROUND_FLOWS = 160;
  localparam int ROUNDS = 4;
  localparam int AHEAD_FLOWS = 100;

  // Relocation: both buckets of every flow inside a region of 128 buckets
  localparam int REGION_BUCKETS = 128;
  localparam int FIRST_GROUP = 150;
  localparam int SECOND_GROUP = 60;

  // ---------------------------------------------------------------------------
  // Visits seen on the HBM read port
  // ---------------------------------------------------------------------------

  // Read IDs of source 3 are the wheel's, and of source 1 the flow table's.
  // After the wheel reads a watched record, the flow table's next read of it
  // is the expiry task's read of the key line; the racing frame is put delay
  // cycles after that read, so a backlog of visits does not shift it.
  localparam bit [1:0] TIMER_SOURCE = 2'd3;
  localparam bit [1:0] TABLE_SOURCE = 2'd1;

  int     watcher_of  [bit [39:0]];
  longint armed_after [int];
  int     delay_of    [int];
  bytes_t racing_frame[int];
  bit     visited     [int];
  longint visit_cycle [int];
  bytes_t due         [longint][$];

  always @(posedge h.clk) begin
    if (h.rst_n && h.m_axi_hbm_arvalid && h.m_axi_hbm_arready &&
        watcher_of.exists(h.m_axi_hbm_araddr)) begin
      int flow;
      flow = watcher_of[h.m_axi_hbm_araddr];
      if (!visit_cycle.exists(flow) && h.cycles >= armed_after[flow]) begin
        if (h.m_axi_hbm_arid[7:6] == TIMER_SOURCE) begin
          visited[flow] = 1'b1;
        end else if (h.m_axi_hbm_arid[7:6] == TABLE_SOURCE && visited.exists(flow)) begin
          visit_cycle[flow] = h.cycles;
          due[h.cycles+delay_of[flow]].push_back(racing_frame[flow]);
        end
      end
    end
    if (due.exists(h.cycles)) begin
      foreach (due[h.cycles][i]) put(due[h.cycles][i]);
      due.delete(h.cycles);
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic hd_ref_pkt udp_ends(int number, int salt = 0);
    hd_ref_pkt pkt = new();
    pkt.src = 128'(32'h0A40_0000 + number);
    pkt.dst = 128'(32'h0A50_0000 + salt);
    pkt.sport = 16'(2000 + number % 50000);
    pkt.dport = 16'(3000 + salt % 60000);
    return pkt;
  endfunction

  function automatic bytes_t udp_frame(hd_ref_pkt ends, bit reverse, int length);
    hd_ref_pkt pkt = reverse ? ends.reply() : ends.clone();
    pkt.payload = ref_filler(length);
    return pkt.build();
  endfunction

  // Slot of the record holding the key of frame, or -1
  task automatic find_slot(bytes_t frame, output int slot);
    hd_ref_desc desc = ref_parse(frame, cfg);
    int slots[4] = '{
        2 * desc.bucket1, 2 * desc.bucket1 + 1, 2 * desc.bucket2, 2 * desc.bucket2 + 1
    };
    slot = -1;
    foreach (slots[s]) begin
      bit [511:0] line;
      bit same = 1'b1;
      h.hbm_read_line(40'(slot_addr(slots[s])), line);
      foreach (desc.key[j]) if (line[8*(KEY_LAST_BYTE-j)+:8] != desc.key[j]) same = 1'b0;
      if (line[8*KEY_VALID] && same) slot = slots[s];
    end
  endtask

  task automatic start_wheel(int unsigned udp_units);
    h.csr_write(CSR_TIMEOUT_EST, 32'd4000);
    h.csr_write(CSR_TIMEOUT_CLOSING, 32'd4000);
    h.csr_write(CSR_TIMEOUT_CLOSED, 32'd4000);
    h.csr_write(CSR_TIMEOUT_UDP, udp_units);
    h.csr_write(CSR_TICK_NS, TICK);
  endtask

  function automatic void next_phase();
    h.rx_frames.delete();
    h.tx_frames.delete();
    sb.got_blocks.delete();
    sb.got_events.delete();
    watcher_of.delete();
    armed_after.delete();
    delay_of.delete();
    racing_frame.delete();
    visited.delete();
    visit_cycle.delete();
    due.delete();
    phase++;
  endfunction

  // A flow-end record keeps bits [49:10] of the last time and fills the
  // rest from its own time
  function automatic bit same_last(longint unsigned got, longint unsigned want);
    return (got >> LINE_TIME_SHIFT) == (want >> LINE_TIME_SHIFT) && got >= want;
  endfunction

  // ---------------------------------------------------------------------------
  // Expiry against a packet of the same flow
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned first_ts;
    longint unsigned race_ts;
    int              first_bytes;
    int              race_bytes;
    bit [31:0]       flow_id;
    int              delay;
    bit              by_visit;
  } race_t;

  race_t races[int];

  // Each flow sends one frame, goes idle, and meets a packet from the other
  // end placed against its expiry; every packet must be counted once, in
  // the record that ends the flow or in a flow of its own
  task automatic race_phase();
    int number = 0;
    int first_id[int];
    int index_of_id[int];
    int joined = 0;
    int closed_join = 0;
    int restarted = 0;
    hd_end_body_t bodies[bit [31:0]][$];
    longint unsigned times[bit [31:0]][$];

    start_wheel(RACE_UNITS);

    // Rounds keyed to the task's read
    for (int round = 0; round <= ROUNDS; round++) begin
      int first = number;
      bit ahead = (round == ROUNDS);
      int count = ahead ? AHEAD_FLOWS : ROUND_FLOWS;
      for (int k = 0; k < count; k++) begin
        hd_ref_pkt ends = udp_ends(number, round);
        bytes_t frame = udp_frame(ends, 0, 18 + k % 40);
        race_t race;
        racing_frame[number] = udp_frame(ends, 1, 10 + k % 30);
        race.first_bytes = ref_parse(frame, cfg).payload_len;
        race.race_bytes = ref_parse(racing_frame[number], cfg).payload_len;
        race.flow_id = ref_parse(frame, cfg).flow_id;
        race.race_ts = 0;
        race.by_visit = !ahead;
        race.delay = ahead ? (-40 + 2 * k) : (round * ROUND_FLOWS + k);
        races[number] = race;
        first_id[number] = next_id;
        put(frame);
        h.wait_cycles(20);
        number++;
      end
      wait_rx();
      h.wait_cycles(200);

      // Arm the flows by slot, or schedule them by their deadline; inserts
      // may still be queued, so a flow without a record is looked for again
      foreach (h.rx_frames[i]) index_of_id[h.rx_frames[i].id] = i;
      for (int n = first; n < number; n++) begin
        int slot;
        hd_frame frame = h.rx_frames[index_of_id[first_id[n]]];
        longint first_cycle = longint'(real'(frame.ts) / CYCLE_NS);
        races[n].first_ts = frame.ts;
        find_slot(frame.data, slot);
        for (int tries = 0; slot < 0 && tries < 20; tries++) begin
          h.wait_cycles(50);
          find_slot(frame.data, slot);
        end
        if (slot < 0) begin
          sb.error($sformatf("race flow %0d: no record after its first frame", n));
          continue;
        end
        if (races[n].by_visit) begin
          watcher_of[40'(slot_addr(slot))] = n;
          armed_after[n] = first_cycle + longint'(real'(RACE_NS - 600) / CYCLE_NS);
          delay_of[n] = races[n].delay;
        end else begin
          longint at = first_cycle + longint'(real'(RACE_NS) / CYCLE_NS) + races[n].delay;
          if (at <= h.cycles) sb.error($sformatf("race flow %0d scheduled in the past", n));
          due[at].push_back(racing_frame[n]);
          visit_cycle[n] = -1;
        end
      end

      // Every racing packet out before the next round
      for (int waited = 0; waited < int'(real'(3 * RACE_NS) / CYCLE_NS) + 40 * count &&
           (visit_cycle.size() != number || due.size() != 0); waited += 50) begin
        h.wait_cycles(50);
      end
      if (visit_cycle.size() != number || due.size() != 0) begin
        sb.error($sformatf("round %0d: %0d of %0d visits seen, %0d packets waiting", round,
                           visit_cycle.size(), number, due.size()));
      end
    end

    // Everything expires again
    h.wait_cycles(int'(real'(RACE_NS + 2 * TICK + SLACK_NS) / CYCLE_NS));
    settle(3000);
    drain_rings();

    // Racing packets by flow ID, and the records of each flow
    begin
      int by_flow[bit [31:0]];
      foreach (races[n]) by_flow[races[n].flow_id] = n;
      foreach (h.rx_frames[i]) begin
        hd_ref_desc desc = ref_parse(h.rx_frames[i].data, cfg);
        if (desc.dir && by_flow.exists(desc.flow_id)) begin
          races[by_flow[desc.flow_id]].race_ts = h.rx_frames[i].ts;
        end
      end
    end
    foreach (sb.got_events[g]) begin
      if (sb.got_events[g].hdr.kind != EVENT_FLOW_END) begin
        sb.error($sformatf("race phase: event of kind %0d", sb.got_events[g].hdr.kind));
        continue;
      end
      bodies[sb.got_events[g].hdr.flow_id].push_back(hd_end_body_t'(sb.got_events[g].body));
      times[sb.got_events[g].hdr.flow_id].push_back(longint'(sb.got_events[g].hdr.time_ns));
    end

    // One record holding both packets, or two records, one per packet. A
    // record may not be formed before its deadline. The deadlines here are
    // 47 ns apart, closer than the wheel visits them, so its ticks run late
    // and no upper bound is checked.
    foreach (races[n]) begin
      race_t race = races[n];
      hd_end_body_t got[$];
      longint unsigned at[$];
      string shape = "";
      if (bodies.exists(race.flow_id)) begin
        got = bodies[race.flow_id];
        at  = times[race.flow_id];
      end
      if (race.race_ts == 0) begin
        sb.error($sformatf("race flow %0d: racing packet not accepted", n));
        continue;
      end
      if (got.size() == 1) begin
        if (got[0].dir0.packets != 1 || got[0].dir1.packets != 1 ||
            got[0].dir0.bytes != 64'(race.first_bytes) ||
            got[0].dir1.bytes != 64'(race.race_bytes) || got[0].first_time != race.first_ts ||
            !same_last(got[0].last_time, race.race_ts)) begin
          shape = "one record whose counts or times are not both packets'";
        end else if (at[0] < race.first_ts + RACE_NS) begin
          shape = "one record formed before the deadline";
        end else if (at[0] >= race.race_ts + RACE_NS) begin
          joined++;
        end else begin
          closed_join++;
        end
      end else if (got.size() == 2) begin
        int older = (got[0].first_time <= got[1].first_time) ? 0 : 1;
        hd_end_body_t first = got[older];
        hd_end_body_t second = got[1-older];
        if (first.dir0.packets != 1 || first.dir1.packets != 0 ||
            first.dir0.bytes != 64'(race.first_bytes) || first.first_time != race.first_ts ||
            !same_last(first.last_time, race.first_ts) || second.dir0.packets != 0 ||
            second.dir1.packets != 1 || second.dir1.bytes != 64'(race.race_bytes) ||
            second.first_time != race.race_ts || !same_last(second.last_time, race.race_ts)) begin
          shape = "two records that do not split the packets";
        end else if (at[older] < race.first_ts + RACE_NS ||
                     at[1-older] < race.race_ts + RACE_NS) begin
          shape = "two records, one formed before its deadline";
        end else begin
          restarted++;
        end
      end else begin
        shape = $sformatf("%0d records", got.size());
      end
      if (shape != "") begin
        sb.error($sformatf(
                 "race flow %0d (%08x, %s %0d cycles): %s; first %0d, packet %0d, visit cycle %0d",
                 n, race.flow_id, race.by_visit ? "task read +" : "deadline +", race.delay, shape,
                 race.first_ts, race.race_ts, visit_cycle.exists(n) ? visit_cycle[n] : -2));
        foreach (got[r]) begin
          sb.note($sformatf("  record at %0d: first %0d last %0d dir0 %0d/%0d dir1 %0d/%0d", at[r],
                            got[r].first_time, got[r].last_time, got[r].dir0.packets,
                            got[r].dir0.bytes, got[r].dir1.packets, got[r].dir1.bytes));
        end
      end
    end
    sb.note($sformatf("race: %0d packets joined the live flow, %0d joined the expired cell, %0d started a new flow",
                      joined, closed_join, restarted));
    if (restarted == 0 || joined == 0) begin
      sb.error("the sweep did not cross the expiry task: one outcome never seen");
    end

    // Every frame leaves once and unchanged, and the table is empty
    begin
      int left[int];
      foreach (h.tx_frames[i]) begin
        int id = h.tx_frames[i].id;
        if (left.exists(id)) sb.error($sformatf("race phase: frame %0d left twice", id));
        left[id] = 1;
        if (h.tx_frames[i].mirror) sb.error($sformatf("race phase: frame %0d mirrored", id));
      end
      foreach (h.rx_frames[i]) begin
        if (!left.exists(h.rx_frames[i].id)) begin
          sb.error($sformatf("race phase: frame %0d never left", h.rx_frames[i].id));
        end
      end
    end
    for (int slot = 0; slot < 2 << 10; slot++) begin
      bit [511:0] line;
      h.hbm_read_line(40'(slot_addr(slot)), line);
      if (line[8*KEY_VALID]) begin
        sb.error($sformatf("race phase: slot %0d still holds flow %08x", slot,
                           line[8*KEY_FLOW_ID+:32]));
      end
    end
    read_counters();
    if (counters[CNT_FLOW_ENDS] != longint'(sb.got_events.size())) begin
      sb.error($sformatf("FLOW_ENDS %0d, %0d records written", counters[CNT_FLOW_ENDS],
                         sb.got_events.size()));
    end
    if (counters[CNT_INSERTS] != counters[CNT_DELETES]) begin
      sb.error($sformatf("INSERTS %0d, DELETES %0d with every flow expired", counters[CNT_INSERTS],
                         counters[CNT_DELETES]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Relocation beside the wheel
  // ---------------------------------------------------------------------------

  // A frame of a new UDP flow whose buckets both lie in the region
  function automatic bytes_t region_frame(ref int salt);
    forever begin
      hd_ref_pkt ends = udp_ends(60000 + salt, 7);
      bytes_t frame = udp_frame(ends, 0, 20);
      hd_ref_desc desc = ref_parse(frame, cfg);
      salt++;
      if (desc.bucket1 < REGION_BUCKETS && desc.bucket2 < REGION_BUCKETS &&
          desc.bucket1 != desc.bucket2) begin
        return frame;
      end
    end
  endfunction

  // Slot of every flow of the region, seen by scans of its slots; a flow
  // seen in a second slot was moved
  int home[bit [31:0]];
  int moved[bit [31:0]];

  task automatic scan_region();
    for (int slot = 0; slot < 2 * REGION_BUCKETS; slot++) begin
      bit [511:0] line;
      bit [31:0] flow_id;
      h.hbm_read_line(40'(slot_addr(slot)), line);
      if (!line[8*KEY_VALID]) continue;
      flow_id = line[8*KEY_FLOW_ID+:32];
      if (!home.exists(flow_id)) home[flow_id] = slot;
      else if (home[flow_id] != slot && !moved.exists(flow_id)) moved[flow_id] = slot;
    end
  endtask

  task automatic relocation_phase();
    int salt = 0;
    longint unsigned move_ns = 1024 * MOVE_UNITS;
    bit scanning = 1'b1;
    // The phase reports its own first differences
    sb.max_reports = sb.errors + 60;
    start_wheel(MOVE_UNITS);
    model.age = new(TICK);
    model.age.timeout_est = 4000;
    model.age.timeout_closing = 4000;
    model.age.timeout_closed = 4000;
    model.age.timeout_udp = MOVE_UNITS;

    fork
      while (scanning) begin
        scan_region();
        h.wait_cycles(100);
      end
      begin
        // The first group fills the region to 0.59; the second arrives while
        // the first group's flows are visited and expire
        repeat (FIRST_GROUP) begin
          put(region_frame(salt));
          h.wait_cycles(30);
        end
        h.wait_cycles(int'(real'(move_ns - 4000) / CYCLE_NS) - 30 * FIRST_GROUP);
        repeat (SECOND_GROUP) begin
          put(region_frame(salt));
          h.wait_cycles(60);
        end
        wait_rx();
        h.wait_cycles(int'(real'(move_ns + TICK + SLACK_NS) / CYCLE_NS) + 1000);
        scanning = 1'b0;
      end
    join
    settle(3000);

    sb.note($sformatf("relocation: %0d flows seen in the region, %0d of them moved", home.size(),
                      moved.size()));
    if (moved.size() == 0) sb.error("no flow of the region was moved");
    drain_rings();
    refusal_run_model(longint'($realtime));
    foreach (model.age.open_text[i]) sb.error({"outcome open: ", model.age.open_text[i]});
    // Deadlines 70 ns apart back the wheel up, so record times are not
    // held to one tick here
    ref_compare();
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  task automatic run();
    h.reset_dut();
    ref_start(10);
    race_phase();

    h.reset_dut();
    next_phase();
    ref_start(10);
    relocation_phase();
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
