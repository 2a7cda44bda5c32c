// =============================================================================
// tb_top_expiry_late.sv: frames that run in the cell after an expiry
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_expiry_late;
  `HD_TOP_HARNESS(#(
      .MAX_CYCLES(1_500_000)
  ))

  `include "dv/top/tests/hd_ref_test.svh"

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  localparam int unsigned TICK = 256;
  localparam int unsigned UDP_UNITS = 10;
  localparam longint unsigned UDP_NS = 1024 * UDP_UNITS;
  localparam int unsigned LONG_UNITS = 4000;
  localparam real CYCLE_NS = 2.353;
  localparam int FLOWS = 96;
  localparam int DELAY_STEP = 5;

  // ---------------------------------------------------------------------------
  // Expiry task reads seen on the HBM read port
  // ---------------------------------------------------------------------------

  // Read IDs of source 3 are the wheel's, and of source 1 the flow table's.
  // The flow table's first read of a watched record after the wheel's visit
  // is the expiry task's read of the key line, and the flow's second frame
  // is put a set number of cycles after it.
  localparam bit [1:0] TIMER_SOURCE = 2'd3;
  localparam bit [1:0] TABLE_SOURCE = 2'd1;

  bit     watching = 1'b0;
  int     watcher_of [bit [39:0]];
  int     delay_of   [int];
  bytes_t second     [int];
  bit     visited    [int];
  longint task_cycle [int];
  bytes_t due        [longint][$];

  always @(posedge h.clk) begin
    if (watching && h.rst_n && h.m_axi_hbm_arvalid && h.m_axi_hbm_arready &&
        watcher_of.exists(h.m_axi_hbm_araddr)) begin
      int flow;
      flow = watcher_of[h.m_axi_hbm_araddr];
      if (!task_cycle.exists(flow)) begin
        if (h.m_axi_hbm_arid[7:6] == TIMER_SOURCE) begin
          visited[flow] = 1'b1;
        end else if (h.m_axi_hbm_arid[7:6] == TABLE_SOURCE && visited.exists(flow)) begin
          task_cycle[flow] = h.cycles;
          due[h.cycles+delay_of[flow]].push_back(second[flow]);
        end
      end
    end
    if (watching && due.exists(h.cycles)) begin
      foreach (due[h.cycles][i]) put(due[h.cycles][i]);
      due.delete(h.cycles);
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic hd_ref_pkt udp_ends(int number);
    hd_ref_pkt pkt = new();
    pkt.src = 128'(32'h0A74_0000 + number);
    pkt.dst = 128'(32'h0A75_0001);
    pkt.sport = 16'(38000 + number);
    pkt.dport = 16'd5000;
    return pkt;
  endfunction

  function automatic bytes_t with_attack(int length, int at);
    bytes_t data = ref_filler(length);
    bytes_t literal = str_bytes("attack");
    foreach (literal[i]) data[at+i] = literal[i];
    return data;
  endfunction

  // Hits of the automaton over data from the root, as "pattern@offset"
  function automatic void hits_of(bytes_t data, longint unsigned base, ref int count[string]);
    int state = 0;
    int hits[$];
    foreach (data[i]) begin
      state = automaton.step(state, data[i], hits);
      foreach (hits[k]) count[$sformatf("%0d@%0d", hits[k], base + longint'(i))]++;
    end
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

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  task automatic run();
    bytes_t first_payload[FLOWS];
    bytes_t second_payload[FLOWS];
    bit [31:0] flow_ids[FLOWS];
    longint unsigned second_ts[FLOWS];
    hd_end_body_t bodies[bit [31:0]][$];
    longint unsigned times[bit [31:0]][$];
    int got[bit [31:0]][string];
    int joined = 0;
    int joined_expired = 0;
    int restarted = 0;

    h.reset_dut();
    ref_start(10);
    h.csr_write(CSR_TIMEOUT_EST, LONG_UNITS);
    h.csr_write(CSR_TIMEOUT_CLOSING, LONG_UNITS);
    h.csr_write(CSR_TIMEOUT_CLOSED, LONG_UNITS);
    h.csr_write(CSR_TIMEOUT_UDP, UDP_UNITS);
    h.csr_write(CSR_TICK_NS, TICK);

    // First frames, "attack" at their start
    for (int n = 0; n < FLOWS; n++) begin
      hd_ref_pkt pkt = udp_ends(n);
      first_payload[n] = with_attack(20 + n % 41, 0);
      second_payload[n] = with_attack(30 + n % 23, 5 + n % 16);
      pkt.payload = first_payload[n];
      flow_ids[n] = ref_parse(pkt.build(), cfg).flow_id;
      put(pkt.build());
      pkt.payload = second_payload[n];
      second[n] = pkt.build();
      delay_of[n] = DELAY_STEP * n;
      h.wait_cycles(10);
    end
    wait_rx();
    h.wait_cycles(200);

    // Watch each flow's slot for the wheel's visit and the task's read
    for (int n = 0; n < FLOWS; n++) begin
      int slot;
      hd_ref_pkt pkt = udp_ends(n);
      pkt.payload = first_payload[n];
      find_slot(pkt.build(), slot);
      for (int tries = 0; slot < 0 && tries < 20; tries++) begin
        h.wait_cycles(50);
        find_slot(pkt.build(), slot);
      end
      if (slot < 0) sb.error($sformatf("flow %0d: no record after its first frame", n));
      else watcher_of[40'(slot_addr(slot))] = n;
    end
    watching = 1'b1;
    for (int waited = 0; waited < 200_000 && (task_cycle.size() != watcher_of.size() ||
         due.size() != 0); waited += 50) begin
      h.wait_cycles(50);
    end
    if (task_cycle.size() != watcher_of.size() || due.size() != 0) begin
      sb.error($sformatf("%0d of %0d expiry tasks seen, %0d frames waiting", task_cycle.size(),
                         watcher_of.size(), due.size()));
    end
    watching = 1'b0;
    wait_rx();

    // Every flow idle again until it has expired
    h.wait_cycles(int'(real'(UDP_NS + 2 * TICK + 3000) / CYCLE_NS));
    settle(3000);
    drain_rings();

    foreach (h.rx_frames[i]) begin
      hd_ref_desc desc = ref_parse(h.rx_frames[i].data, cfg);
      for (int n = 0; n < FLOWS; n++) begin
        if (desc.flow_id == flow_ids[n] && desc.payload == second_payload[n]) begin
          second_ts[n] = h.rx_frames[i].ts;
        end
      end
    end
    foreach (sb.got_events[e]) begin
      if (sb.got_events[e].hdr.kind != EVENT_FLOW_END) begin
        sb.error($sformatf("event of kind %0d reason %0d", sb.got_events[e].hdr.kind,
                           sb.got_events[e].hdr.reason));
        continue;
      end
      bodies[sb.got_events[e].hdr.flow_id].push_back(hd_end_body_t'(sb.got_events[e].body));
      times[sb.got_events[e].hdr.flow_id].push_back(longint'(sb.got_events[e].hdr.time_ns));
    end
    foreach (sb.got_blocks[b]) begin
      hd_ref_block block = sb.got_blocks[b];
      for (int i = 0; i < block.pattern.size(); i++) begin
        got[block.flow_id][$sformatf("%0d@%0d", block.pattern[i],
                                     block.base + 64'(block.offset[i]))]++;
      end
    end

    // One record with both frames continues the stream; two records start
    // the second frame's stream at offset 0. Every hit once.
    for (int n = 0; n < FLOWS; n++) begin
      int expected[string];
      int seen[string];
      bit [31:0] id = flow_ids[n];
      int records = bodies.exists(id) ? bodies[id].size() : 0;
      int first_length = first_payload[n].size();
      int second_length = second_payload[n].size();
      if (records == 1) begin
        hd_end_body_t body = bodies[id][0];
        if (body.dir0.packets != 2 || body.dir0.bytes != 64'(first_length + second_length)) begin
          sb.error($sformatf("flow %0d (%08x): one record of %0d packets and %0d bytes", n, id,
                             body.dir0.packets, body.dir0.bytes));
          continue;
        end
        if (times[id][0] < second_ts[n] + UDP_NS) joined_expired++;
        else joined++;
        hits_of({first_payload[n], second_payload[n]}, 0, expected);
      end else if (records == 2) begin
        restarted++;
        hits_of(first_payload[n], 0, expected);
        hits_of(second_payload[n], 0, expected);
      end else begin
        sb.error($sformatf("flow %0d (%08x): %0d flow-end records", n, id, records));
        continue;
      end
      if (got.exists(id)) seen = got[id];
      foreach (expected[k]) begin
        if (!seen.exists(k) || seen[k] != expected[k]) begin
          sb.error($sformatf("flow %0d (%08x), %0d record(s), second frame %0d cycles after the task's read: hit %s reported %0d times, expected %0d",
                             n, id, records, delay_of[n], k, seen.exists(k) ? seen[k] : 0,
                             expected[k]));
        end
      end
      foreach (seen[k]) begin
        if (!expected.exists(k)) begin
          sb.error($sformatf("flow %0d (%08x): hit %s is no occurrence", n, id, k));
        end
      end
    end
    sb.note($sformatf("%0d second frames joined the live flow, %0d the expired cell, %0d started a new flow",
                      joined, joined_expired, restarted));
    if (joined_expired == 0) sb.error("no second frame ran in the cell after the expiry");

    // Every frame leaves once and unchanged
    begin
      int left[int];
      foreach (h.tx_frames[i]) begin
        if (left.exists(h.tx_frames[i].id)) begin
          sb.error($sformatf("frame %0d left twice", h.tx_frames[i].id));
        end
        left[h.tx_frames[i].id] = 1;
      end
      foreach (h.rx_frames[i]) begin
        if (!left.exists(h.rx_frames[i].id)) begin
          sb.error($sformatf("frame %0d never left", h.rx_frames[i].id));
        end
      end
    end
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
