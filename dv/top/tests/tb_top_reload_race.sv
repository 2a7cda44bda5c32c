// =============================================================================
// tb_top_reload_race.sv: a reload's renumber visit against segments
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_reload_race;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(2_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  // The racing connections expire 40,960 ns after their last segment
  localparam int unsigned TICK = 64;
  localparam int unsigned EST_UNITS = 40;
  localparam longint unsigned EST_NS = 1024 * EST_UNITS;
  localparam longint unsigned SLACK_NS = 3000;
  localparam real CYCLE_NS = 2.353;
  localparam int RACERS = 64;
  localparam int STEP = 8;

  // ---------------------------------------------------------------------------
  // Visits seen on the HBM read port
  // ---------------------------------------------------------------------------

  // Read IDs of source 3 are the wheel's
  localparam bit [1:0] TIMER_SOURCE = 2'd3;

  int     watcher_of  [bit [39:0]];
  longint armed_after [int];
  int     delay_of    [int];
  bytes_t racing_frame[int];
  longint visit_cycle [int];
  bytes_t due         [longint][$];

  always @(posedge h.clk) begin
    if (h.rst_n && h.m_axi_hbm_arvalid && h.m_axi_hbm_arready &&
        h.m_axi_hbm_arid[7:6] == TIMER_SOURCE && watcher_of.exists(h.m_axi_hbm_araddr)) begin
      int flow;
      flow = watcher_of[h.m_axi_hbm_araddr];
      if (!visit_cycle.exists(flow) && h.cycles >= armed_after[flow]) begin
        visit_cycle[flow] = h.cycles;
        due[h.cycles+delay_of[flow]].push_back(racing_frame[flow]);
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

  task automatic read_status(output bit [31:0] status);
    h.csr_read(CSR_STATUS, status);
  endtask

  // One load of the test's own image while paused and drained; a load that
  // leaves the load number alone must have been refused
  task automatic load_once(output bit refused);
    bit [31:0] earlier;
    bit [31:0] later;
    read_status(earlier);
    h.csr_write(CSR_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_PAUSE) | (1 << CTRL_LOAD_START)));
    h.wait_cycles(4);
    wait_status(STATUS_LOAD_BUSY, 1'b0, 2_000_000, "automaton load");
    read_status(later);
    refused = (later[STATUS_LOAD_NUMBER+:8] == earlier[STATUS_LOAD_NUMBER+:8]);
    if (refused && !later[STATUS_LOAD_REFUSED]) begin
      sb.error($sformatf("load number unchanged without LOAD_REFUSED, STATUS %08x", later));
    end
    if (!refused && (later[STATUS_LOAD_NUMBER+:8] != 8'(earlier[STATUS_LOAD_NUMBER+:8] + 8'd1) ||
                     !later[STATUS_LOAD_DONE] || later[STATUS_LOAD_REFUSED])) begin
      sb.error($sformatf("load from number %0d: STATUS %08x", earlier[STATUS_LOAD_NUMBER+:8],
                         later));
    end
  endtask

  task automatic pause_and_drain();
    h.csr_write(CSR_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_PAUSE)));
    wait_status(STATUS_DRAINED, 1'b1, 400_000, "drain before a load");
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  task automatic run();
    hd_ref_conn racers[RACERS];
    int reload_id;

    h.reset_dut();
    ref_start(10);
    h.csr_write(CSR_TIMEOUT_EST, EST_UNITS);
    h.csr_write(CSR_TIMEOUT_CLOSING, EST_UNITS);
    h.csr_write(CSR_TIMEOUT_CLOSED, EST_UNITS);
    h.csr_write(CSR_TIMEOUT_UDP, EST_UNITS);
    h.csr_write(CSR_TICK_NS, TICK);
    model.age = new(TICK);
    model.age.timeout_est = EST_UNITS;
    model.age.timeout_closing = EST_UNITS;
    model.age.timeout_closed = EST_UNITS;
    model.age.timeout_udp = EST_UNITS;

    // Connections that open, send data and keep alive, so that the wheel
    // visits each of them at its first deadline and finds it active
    foreach (racers[c]) begin
      hd_ref_pkt ends = new();
      ends.src = 128'(32'h0A70_0000 + c);
      ends.dst = 128'(32'h0A71_0000 + c);
      ends.sport = 16'(9200 + c);
      ends.dport = 16'd80;
      racers[c] = new(ends, $urandom, $urandom);
      put(racers[c].syn());
      put(racers[c].syn_ack());
      put(racers[c].ack());
      put(racers[c].data(0, ref_filler(24)));
      h.wait_cycles(80);
    end

    // The keepalives move each deadline about 20 us past the first visit,
    // which then finds the connection active
    h.wait_cycles(int'(real'(EST_NS / 2) / CYCLE_NS) - 80 * RACERS);
    foreach (racers[c]) put(racers[c].data(1, ref_filler(16)));
    wait_rx();

    // Reload the same image; each connection's next visit then finds an
    // older load number and sends a renumber task, which the first half of
    // a literal races, cycle by cycle after the visit's read
    pause_and_drain();
    reload_id = next_id;
    begin
      bit refused;
      h.host_write(load_addr(), automaton.image());
      load_once(refused);
      if (refused) sb.error("the reload was refused");
    end
    h.csr_write(CSR_CTRL, 32'(1 << CTRL_ENABLE));
    foreach (racers[c]) begin
      int slot;
      find_slot(racers[c].ack(), slot);
      if (slot < 0) begin
        sb.error($sformatf("connection %0d has no record", c));
        continue;
      end
      watcher_of[40'(slot_addr(slot))] = c;
      armed_after[c] = h.cycles;
      delay_of[c] = STEP * c;
      racing_frame[c] = racers[c].data(0, {ref_filler(10), str_bytes("att")});
    end
    for (int waited = 0; waited < int'(real'(2 * EST_NS) / CYCLE_NS) &&
         (visit_cycle.size() != RACERS || due.size() != 0); waited += 100) begin
      h.wait_cycles(100);
    end
    if (visit_cycle.size() != RACERS) begin
      sb.error($sformatf("%0d of %0d connections visited after the reload", visit_cycle.size(),
                         RACERS));
    end
    foreach (racers[c]) put(racers[c].data(0, {str_bytes("ack"), ref_filler(10)}));
    wait_rx();

    // The connections expire
    h.wait_cycles(int'(real'(EST_NS + 2 * TICK + SLACK_NS) / CYCLE_NS) + 2000);
    settle(2000);

    // Model: the reload falls before the first racing segment
    foreach (h.rx_frames[i]) begin
      if (h.rx_frames[i].id == reload_id) model.reload(automaton);
      void'(model.process(h.rx_frames[i]));
    end
    model.age.finish(model, longint'($realtime));
    foreach (model.age.open_text[i]) sb.error({"outcome open: ", model.age.open_text[i]});
    // The 64 connections expire within a few ticks of each other, so their
    // ticks run late and the record times are not held to one tick here
    ref_compare();
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
