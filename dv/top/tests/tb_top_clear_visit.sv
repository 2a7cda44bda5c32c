// =============================================================================
// tb_top_clear_visit.sv: table clear against the wheel's block reads
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_clear_visit;
  `HD_TOP_HARNESS(#(
      .MAX_CYCLES(2_000_000)
  ))

  `include "dv/top/tests/hd_ref_test.svh"

  localparam int UDP_UNITS = 6;
  localparam int LONG_UNITS = 4000;
  localparam int FLOWS = 160;
  localparam int RESENT = 16;
  localparam int FINAL_FLOWS = 24;
  localparam int FRAME_GAP = 10;
  localparam int HBM_NS = 300;
  localparam int RETAIN_PAGES_LEAST = 256;
  localparam int POINTS = 5;

  // Sweep of tick period, wait after the first expiry record (cycles) and
  // aim of the clear write against the next block read's first response
  // beat (cycles, negative before it)
  localparam int TICKS[POINTS] = '{100, 200, 300, 100, 300};
  localparam int DELAYS[POINTS] = '{0, 0, 0, 250, 250};
  localparam int AIMS[POINTS] = '{0, -1, 1, 0, 0};

  // The wheel's part of a clear takes 4,096 cycles, and visits in progress
  // are dropped, so they add nothing. The time of the other sweeps is not
  // specified, so a clear during visits must end within the start-up clear
  // of the same settings plus CLEAR_MARGIN cycles for the STATUS polling.
  localparam int CLEAR_MARGIN = 256;
  localparam int CLEAR_WAIT = 40_000;

  // A task already offered to the context manager at the clear still runs,
  // and a UDP expiry task forms its record well within this time, unless its
  // lookup waits for the flow table's part of the clear
  localparam longint unsigned TASK_GRACE_NS = 2_000;
  localparam int AIM_WAIT = 3_000;

  // ---------------------------------------------------------------------------
  // Port watch
  // ---------------------------------------------------------------------------

  longint     clock = 0;

  // HBM reads by ID, for the address of each response beat
  bit  [39:0] read_addr      [256][$];
  longint     read_cycle     [256][$];
  int         timer_reads = 0;
  longint     timer_read_cycle = -1;
  longint     timer_latency = -1;
  longint     timer_beats    [$];

  // Register writes and STATUS reads
  bit  [11:0] write_addr     [$];
  bit  [31:0] write_data     [$];
  bit  [11:0] read_reg       [$];
  longint     ctrl_cycle = -1;
  longint     clear_cycle = -1;
  longint     fall_cycle = -1;
  longint     fall_ns = 0;
  bit         clear_open = 1'b0;

  function automatic bit in_timer(bit [39:0] addr);
    return addr >= TIMER_BASE && addr < RETAIN_BASE;
  endfunction

  /* verilator lint_off BLKSEQ */
  always @(posedge h.clk) begin
    int id;
    bit [11:0] addr;
    bit [31:0] data;
    clock++;
    if (!h.rst_n) begin
      foreach (read_addr[id]) begin
        read_addr[id].delete();
        read_cycle[id].delete();
      end
      write_addr.delete();
      write_data.delete();
      read_reg.delete();
    end else begin
      if (h.m_axi_hbm_rvalid && h.m_axi_hbm_rready && read_addr[h.m_axi_hbm_rid].size() > 0) begin
        id = int'(h.m_axi_hbm_rid);
        if (in_timer(read_addr[id][0])) begin
          if (timer_beats.size() == 0 || timer_beats[$] != clock) timer_beats.push_back(clock);
          if (timer_latency < 0 || clock - read_cycle[id][0] < timer_latency) begin
            timer_latency = clock - read_cycle[id][0];
          end
        end
        if (h.m_axi_hbm_rlast) begin
          void'(read_addr[id].pop_front());
          void'(read_cycle[id].pop_front());
        end
      end
      if (h.m_axi_hbm_arvalid && h.m_axi_hbm_arready) begin
        read_addr[h.m_axi_hbm_arid].push_back(h.m_axi_hbm_araddr);
        read_cycle[h.m_axi_hbm_arid].push_back(clock);
        if (in_timer(h.m_axi_hbm_araddr)) begin
          timer_reads++;
          timer_read_cycle = clock;
        end
      end

      if (h.s_axil_csr_awvalid && h.s_axil_csr_awready) write_addr.push_back(h.s_axil_csr_awaddr);
      if (h.s_axil_csr_wvalid && h.s_axil_csr_wready) write_data.push_back(h.s_axil_csr_wdata);
      while (write_addr.size() > 0 && write_data.size() > 0) begin
        addr = write_addr.pop_front();
        data = write_data.pop_front();
        if (addr == CSR_CTRL) ctrl_cycle = clock;
        if (addr == CSR_CTRL && data[CTRL_TABLE_CLEAR]) begin
          clear_cycle = clock;
          clear_open  = 1'b1;
        end
      end
      if (h.s_axil_csr_rvalid && h.s_axil_csr_rready && read_reg.size() > 0) begin
        addr = read_reg.pop_front();
        if (addr == CSR_STATUS && clear_open && !h.s_axil_csr_rdata[STATUS_CLEAR_BUSY]) begin
          fall_cycle = clock;
          fall_ns    = longint'(h.time_ns);
          clear_open = 1'b0;
        end
      end
      if (h.s_axil_csr_arvalid && h.s_axil_csr_arready) read_reg.push_back(h.s_axil_csr_araddr);
    end
  end
  /* verilator lint_on BLKSEQ */

  // ---------------------------------------------------------------------------
  // Wheel trace
  // ---------------------------------------------------------------------------

  // Lines by slot (key line writes with their timer field, record reads by
  // source) and by flow ID (timer block entries), with block reads by address
  string      slot_trace     [int][$];
  string      entry_trace    [bit [31:0]][$];
  longint unsigned block_reads [bit [39:0]][$];
  longint unsigned key_written [bit [31:0]];
  bit  [39:0] write_queue    [$];

  function automatic void trace_reset();
    slot_trace.delete();
    entry_trace.delete();
    block_reads.delete();
    key_written.delete();
  endfunction

  /* verilator lint_off BLKSEQ */
  always @(posedge h.clk) begin
    longint unsigned now;
    bit [39:0] addr;
    bit [511:0] line;
    bit [63:0] entry;
    now = longint'(h.time_ns);
    if (!h.rst_n) begin
      write_queue.delete();
    end else begin
      if (h.m_axi_hbm_awvalid && h.m_axi_hbm_awready) write_queue.push_back(h.m_axi_hbm_awaddr);
      if (h.m_axi_hbm_wvalid && h.m_axi_hbm_wready && write_queue.size() > 0) begin
        addr = write_queue.pop_front();
        line = h.m_axi_hbm_wdata;
        if (addr >= TABLE_BASE && addr < SEGMENT_BASE && addr[6:0] == 7'd0) begin
          if (line[15] && !key_written.exists(line[8*KEY_FLOW_ID+:32])) begin
            key_written[line[8*KEY_FLOW_ID+:32]] = now;
          end
          slot_trace[int'((addr - TABLE_BASE) >> 7)].push_back($sformatf(
              "%0d key line written, timer field %04x (stamp %0d, valid %0b)", now, line[15:0],
              line[8:0], line[15]));
        end
        if (addr >= TIMER_BASE && addr < RETAIN_BASE) begin
          for (int w = 1; w < 8; w++) begin
            entry = line[64*w+:64];
            entry_trace[entry[63:32]].push_back($sformatf(
                "%0d entry in block %0d word %0d, slot %0d, stamp %0d, next %0d (valid %0b)", now,
                (addr - TIMER_BASE) >> 6, w, entry[22:0], entry[31:23], line[21:0], line[63]));
          end
        end
      end
      if (h.m_axi_hbm_arvalid && h.m_axi_hbm_arready) begin
        addr = h.m_axi_hbm_araddr;
        if (addr >= TABLE_BASE && addr < SEGMENT_BASE) begin
          slot_trace[int'((addr - TABLE_BASE) >> 7)].push_back($sformatf(
              "%0d record read, source %0d, line %0d, length %0d", now, h.m_axi_hbm_arid[7:6],
              addr[6], h.m_axi_hbm_arlen + 1));
        end
        if (addr >= TIMER_BASE && addr < RETAIN_BASE) begin
          for (int l = 0; l <= int'(h.m_axi_hbm_arlen); l++) begin
            block_reads[addr+40'(64*l)].push_back(now);
          end
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // Everything seen at the ports for one flow of the model
  function automatic void show_flow(hd_ref_flow flow, string why);
    int slots[$] = '{
        2 * flow.desc.bucket1,
        2 * flow.desc.bucket1 + 1,
        2 * flow.desc.bucket2,
        2 * flow.desc.bucket2 + 1
    };
    $display("%s: %s: flow %08x %s, last time %0d, deadline %0d, buckets %0d and %0d", h.test, why,
             flow.desc.flow_id, flow.desc.key_text, flow.last_time, model.age.deadline(flow),
             flow.desc.bucket1, flow.desc.bucket2);
    foreach (slots[s]) begin
      string lines[$];
      if (!slot_trace.exists(slots[s])) continue;
      lines = slot_trace[slots[s]];
      foreach (lines[t]) $display("%s:   slot %0d: %s", h.test, slots[s], lines[t]);
    end
    if (entry_trace.exists(flow.desc.flow_id)) begin
      string entries[$] = entry_trace[flow.desc.flow_id];
      foreach (entries[t]) begin
        string text = entries[t];
        longint unsigned block;
        longint unsigned written;
        void'($sscanf(text, "%d entry in block %d", written, block));
        $display("%s:   %s", h.test, text);
        if (block_reads.exists(TIMER_BASE + 40'(64 * block))) begin
          longint unsigned reads[$] = block_reads[TIMER_BASE+40'(64*block)];
          foreach (reads[r]) begin
            if (reads[r] >= written) $display("%s:     block %0d read at %0d", h.test, block, reads[r]);
          end
        end
      end
    end
  endfunction

  // An insert's entry is placed by its timeout from the end of the 1,024 ns
  // unit in which its notice is taken, which may be later than the deadline.
  // The notice is taken once its key line write has entered the memory
  // queue, and that write is seen here as it leaves.
  function automatic longint unsigned insert_due(hd_ref_flow flow);
    longint unsigned due = model.age.deadline(flow);
    longint unsigned unit_end;
    if (!key_written.exists(flow.desc.flow_id)) return due;
    unit_end = 1024 * (key_written[flow.desc.flow_id] / 1024 + 1);
    if (unit_end + model.age.timeout_ns(flow.state) > due) due = unit_end + model.age.timeout_ns(flow.state);
    return due;
  endfunction

  function automatic hd_ref_flow flow_by_id(bit [31:0] flow_id);
    foreach (model.flow_order[i]) begin
      if (model.flows[model.flow_order[i]].desc.flow_id == flow_id) return model.flows[model.flow_order[i]];
    end
    foreach (model.flows[k]) if (model.flows[k].desc.flow_id == flow_id) return model.flows[k];
    return null;
  endfunction

  // ---------------------------------------------------------------------------
  // Set-up and flows
  // ---------------------------------------------------------------------------

  task automatic start_up(int tick);
    h.wait_cycles(4);
    h.csr_write(CSR_RETAIN_PAGES, RETAIN_PAGES_LEAST);
    ref_start(10);
    h.csr_write(CSR_TIMEOUT_EST, LONG_UNITS);
    h.csr_write(CSR_TIMEOUT_CLOSING, LONG_UNITS);
    h.csr_write(CSR_TIMEOUT_CLOSED, LONG_UNITS);
    h.csr_write(CSR_TIMEOUT_UDP, UDP_UNITS);
    h.csr_write(CSR_TICK_NS, tick);
  endtask

  function automatic hd_ref_pkt flow_of(int number);
    hd_ref_pkt pkt = new();
    pkt.src = 128'(32'h0A7C_0000 + number);
    pkt.dst = 128'(32'h0A7D_0001);
    pkt.sport = 16'(20000 + number);
    pkt.dport = 16'd6100;
    return pkt;
  endfunction

  // A fresh model for the frames after a clear. Its window for a record's
  // time takes the longer tick, because the first tick after the clear may
  // still come at the period written before it.
  function automatic void fresh_model(int tick, int previous_tick);
    model = new(cfg, automaton);
    model.age = new((tick > previous_tick) ? tick : previous_tick);
    model.age.timeout_est = LONG_UNITS;
    model.age.timeout_closing = LONG_UNITS;
    model.age.timeout_closed = LONG_UNITS;
    model.age.timeout_udp = UDP_UNITS;
    h.rx_frames.delete();
    h.tx_frames.delete();
    trace_reset();
    sb.got_blocks.delete();
    sb.got_events.delete();
  endfunction

  task automatic send_flows(int numbers[$]);
    foreach (numbers[i]) begin
      hd_ref_pkt pkt = flow_of(numbers[i]);
      pkt.payload = ref_filler(20 + numbers[i] % 40);
      put(pkt.build());
      h.wait_cycles(FRAME_GAP);
    end
    wait_rx();
  endtask

  task automatic wait_forwarded(int count);
    int waited = 0;
    while (h.tx_frames.size() < count && waited < 50_000) begin
      h.wait_cycles(20);
      waited += 20;
    end
    if (h.tx_frames.size() != count) begin
      sb.error($sformatf("%0d of %0d frames left", h.tx_frames.size(), count));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Clear aimed at a block read
  // ---------------------------------------------------------------------------

  // The HBM model answers every read after exactly HBM_NS, so the first beat
  // of a block read comes timer_latency cycles after its request unless
  // another burst holds the read channel. The register slave takes a write
  // lag cycles after it is offered at a falling edge, as measured on the
  // write of CTRL before it.
  task automatic aim_clear(int aim, longint lag, output bit aimed);
    int seen = timer_reads;
    int waited = 0;
    longint target;
    aimed = 1'b0;
    while (timer_reads == seen && waited < AIM_WAIT) begin
      @(negedge h.clk);
      waited++;
    end
    if (timer_reads != seen) begin
      longint latency = (timer_latency > 0) ? timer_latency :
          longint'($ceil(real'(HBM_NS) / 2.353)) + 1;
      target = timer_read_cycle + latency + longint'(aim);
      if (clock < target - lag) begin
        while (clock < target - lag) @(negedge h.clk);
        aimed = 1'b1;
      end
    end
    h.csr_write(CSR_CTRL, 32'(1 << CTRL_TABLE_CLEAR));
  endtask

  // STATUS read back to back until CLEAR_BUSY falls or the wait ends
  task automatic wait_clear(int limit, output bit done);
    bit [31:0] status;
    longint start = clock;
    do h.csr_read(CSR_STATUS, status); while (status[STATUS_CLEAR_BUSY] && clock - start < limit);
    done = !status[STATUS_CLEAR_BUSY];
  endtask

  // Signed distance from the clear write to the nearest block-read beat,
  // or none within 64 cycles
  function automatic string nearest_beat(longint at, output longint offset);
    bit found = 1'b0;
    offset = 0;
    foreach (timer_beats[i]) begin
      longint distance = timer_beats[i] - at;
      if (distance < -64 || distance > 64) continue;
      if (!found || (distance < 0 ? -distance : distance) < (offset < 0 ? -offset : offset)) begin
        offset = distance;
        found  = 1'b1;
      end
    end
    return found ? $sformatf("%0d", offset) : "none";
  endfunction

  // ---------------------------------------------------------------------------
  // Records of the flows a clear ended
  // ---------------------------------------------------------------------------

  // Every record must be the expiry record of one of the flows, as the
  // model forms it, once, in its window and no later than the clear's end.
  // A record formed later than TASK_GRACE_NS after the clear write comes
  // from a task whose lookup was offered before the clear and waited for the
  // flow table's part of it, so it may fall after its window, but that
  // window must have opened before the clear write. A flow whose window
  // closed before the clear write must have one.
  int late_records;

  function automatic int check_cleared(longint unsigned clear_ns, longint unsigned end_ns,
                                       string label);
    int by_text[string][$];
    bit taken[int];
    int records = 0;
    longint unsigned far = clear_ns + 64'd1_000_000_000;
    late_records = 0;
    model.age.finish(model, far);
    foreach (model.events[i]) begin
      hd_ref_flow flow = flow_by_id(model.events[i].hdr.flow_id);
      if (model.events[i].hdr.reason == END_EXPIRY && flow != null) begin
        model.age.latest[i] = insert_due(flow) + model.age.tick_ns + model.age.slack_ns;
      end
    end
    foreach (model.events[i]) begin
      by_text[hd_ref_scoreboard::event_text(model.events[i])].push_back(i);
    end
    foreach (sb.got_events[g]) begin
      hd_event_t record = sb.got_events[g];
      string text = hd_ref_scoreboard::event_text(record);
      int index;
      longint unsigned at = longint'(record.hdr.time_ns);
      if (record.hdr.kind != EVENT_FLOW_END || record.hdr.reason != END_EXPIRY) begin
        sb.error($sformatf("%s: record of kind %0d reason %0d", label, record.hdr.kind,
                           record.hdr.reason));
        continue;
      end
      if (!by_text.exists(text) || by_text[text].size() == 0) begin
        sb.error($sformatf("%s: expiry record of flow %08x that matches no flow of the model, or a second one",
                           label, record.hdr.flow_id));
        sb.explain_event(model, text);
        continue;
      end
      index = by_text[text].pop_front();
      taken[index] = 1'b1;
      records++;
      if (at > clear_ns + TASK_GRACE_NS) begin
        late_records++;
        if (model.age.earliest[index] > clear_ns) begin
          sb.error($sformatf("%s: expiry record of flow %08x formed %0d ns after the clear write, whose window opened at %0d ns, after it",
                             label, record.hdr.flow_id, at - clear_ns, model.age.earliest[index]));
        end
      end else if (at < model.age.earliest[index] || at > model.age.latest[index]) begin
        sb.error($sformatf("%s: expiry record of flow %08x at %0d ns, expected %0d to %0d", label,
                           record.hdr.flow_id, at, model.age.earliest[index],
                           model.age.latest[index]));
      end
      if (at > end_ns) begin
        sb.error($sformatf("%s: expiry record of flow %08x formed at %0d ns, after the clear ended at %0d ns",
                           label, record.hdr.flow_id, at, end_ns));
      end
    end
    foreach (model.events[i]) begin
      if (!taken.exists(i) && model.age.latest[i] < clear_ns) begin
        hd_ref_flow flow = flow_by_id(model.events[i].hdr.flow_id);
        sb.error($sformatf("%s: no expiry record of flow %08x, due by %0d ns, before the clear at %0d ns",
                           label, model.events[i].hdr.flow_id, model.age.latest[i], clear_ns));
        if (flow != null) show_flow(flow, "missing");
      end
    end
    return records;
  endfunction

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  task automatic run();
    string rows[$];
    int coinciding = 0;
    longint clear_reference;
    int previous_tick = TICKS[0];
    int first_flow = 0;
    int last_numbers[$];

    h.csr_delay_max = 0;
    h.csr_ready_pct = 100;
    h.hbm_min_ns = HBM_NS;
    h.hbm_max_ns = HBM_NS;
    h.reset_dut();
    start_up(TICKS[0]);
    clear_reference = fall_cycle - clear_cycle;
    sb.note($sformatf("start-up clear written at cycle %0d, CLEAR_BUSY seen clear at cycle %0d (%0d cycles)",
                      clear_cycle, fall_cycle, clear_reference));

    for (int point = 0; point < POINTS; point++) begin
      int numbers[$];
      bit [31:0] produced;
      bytes_t data;
      longint unsigned first_latest = '1;
      longint unsigned clear_ns;
      longint offset;
      string beat;
      bit aimed;
      bit done;
      longint lag;
      longint called;
      int records;
      int errors_before = sb.errors;
      string label = $sformatf("point %0d (tick %0d ns, delay %0d, aim %0d)", point, TICKS[point],
                               DELAYS[point], AIMS[point]);

      // New flows, the first ones on tuples of the flows the last clear ended
      fresh_model(TICKS[point], previous_tick);
      h.csr_write(CSR_CTRL, 32'(1 << CTRL_ENABLE));
      cfg.enable = 1'b1;
      foreach (last_numbers[i]) if (i < RESENT) numbers.push_back(last_numbers[i]);
      while (numbers.size() < FLOWS) numbers.push_back(first_flow++);
      last_numbers = numbers;
      send_flows(numbers);
      wait_forwarded(FLOWS);
      ref_run_model();
      foreach (model.flow_order[i]) begin
        longint unsigned latest = model.age.deadline(model.flows[model.flow_order[i]]) +
            model.age.tick_ns + model.age.slack_ns;
        if (latest < first_latest) first_latest = latest;
      end

      // The wheel must tick after the clear: the first record by the first
      // flow's window
      do begin
        h.host_read(evt_prod(), 4, data);
        produced = 32'(le32(data));
        if (produced == 32'(evt_cons)) h.wait_cycles(10);
      end while (produced == 32'(evt_cons) && longint'(h.time_ns) <= first_latest);
      if (produced == 32'(evt_cons)) begin
        sb.error($sformatf("%s: no expiry record by %0d ns, so the wheel did not tick", label,
                           first_latest));
      end

      // Disable, then the clear aimed at the next block read
      h.wait_cycles(DELAYS[point]);
      @(negedge h.clk);
      called = clock;
      h.csr_write(CSR_CTRL, 32'd0);
      lag = ctrl_cycle - called;
      timer_beats.delete();
      aim_clear(AIMS[point], lag, aimed);
      clear_ns = longint'(h.time_ns);
      wait_clear(CLEAR_WAIT, done);
      beat = nearest_beat(clear_cycle, offset);
      if (beat == "0") coinciding++;

      // Records the block had written by then
      h.wait_quiet(500);
      drain_rings();
      records = check_cleared(clear_ns, done ? fall_ns : longint'(h.time_ns), label);
      sb.check_egress(model, h.tx_frames);
      sb.check_hits(model);

      if (!done) begin
        sb.error($sformatf("%s: CLEAR_BUSY still set %0d cycles after the clear", label,
                           clock - clear_cycle));
      end else if (fall_cycle - clear_cycle > clear_reference + CLEAR_MARGIN) begin
        sb.error($sformatf("%s: CLEAR_BUSY fell %0d cycles after the clear, bound %0d", label,
                           fall_cycle - clear_cycle, clear_reference + CLEAR_MARGIN));
      end
      begin
        string aim_text = aimed ? "" : " (not aimed)";
        string busy_text = done ? $sformatf("fell after %0d cycles", fall_cycle - clear_cycle) :
            $sformatf("still set after %0d cycles", clock - clear_cycle);
        rows.push_back($sformatf(
                       "%s: clear at cycle %0d%s, nearest block-read beat %s, %0d records, %0d formed more than %0d ns after the clear write, CLEAR_BUSY %s, %0d errors",
                       label, clear_cycle, aim_text, beat, records, late_records, TASK_GRACE_NS,
                       busy_text, sb.errors - errors_before));
      end
      $display("%s: %s", h.test, rows[$]);

      // A block left in its clear starts again from reset, so the sweep goes on
      if (!done) begin
        h.reset_dut();
        phase++;
        start_up((point + 1 < POINTS) ? TICKS[point+1] : TICKS[point]);
        last_numbers.delete();
      end else if (point + 1 < POINTS) begin
        h.csr_write(CSR_TICK_NS, TICKS[point+1]);
      end
      previous_tick = TICKS[point];
    end

    // After the last clear: flows on cleared tuples and new ones must be
    // looked up as new flows and expire in their windows
    begin
      int numbers[$];
      int tick = TICKS[POINTS-1];
      fresh_model(tick, previous_tick);
      h.csr_write(CSR_CTRL, 32'(1 << CTRL_ENABLE));
      cfg.enable = 1'b1;
      foreach (last_numbers[i]) if (i < FINAL_FLOWS / 2) numbers.push_back(last_numbers[i]);
      while (numbers.size() < FINAL_FLOWS) numbers.push_back(first_flow++);
      send_flows(numbers);
      h.wait_cycles(int'(real'(1024 * UDP_UNITS + 1024 + 2 * tick + model.age.slack_ns +
                               FRAME_GAP * FINAL_FLOWS * 3) / 2.353));
      settle(1000);
      ref_run_model();
      model.age.finish(model, longint'(h.time_ns));
      foreach (model.age.open_text[i]) sb.error({"outcome open: ", model.age.open_text[i]});
      // Key lines of the cleared flows stay in HBM, so the table is checked
      // only for the new tuples, which were sent after them
      for (int i = 0; i < FINAL_FLOWS / 2 && i < last_numbers.size(); i++) begin
        model.flows[model.flow_order[i]].unchecked = 1'b1;
      end
      ref_compare(1'b0, 1'b1);
      model.age.check_times(sb, model);
      if (sb.got_events.size() != FINAL_FLOWS) begin
        sb.error($sformatf("%0d records after the last clear, expected %0d expiry records",
                           sb.got_events.size(), FINAL_FLOWS));
      end
    end

    foreach (rows[i]) $display("%s: %s", h.test, rows[i]);
    $display("%s: %0d of %0d points had a block-read response beat in the cycle of the clear write",
             h.test, coinciding, POINTS);
    if (coinciding == 0) sb.error("no point met a block-read response in the clear's cycle");
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
