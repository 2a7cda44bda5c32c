// =============================================================================
// tb_top_seg_error.sv: failed chunk write and read-back of a held segment
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_seg_error;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(1_500_000)))

  `include "dv/top/tests/hd_ref_test.svh"

  localparam int HELD_FIRST = 300;
  localparam int HELD_LAST = 700;
  localparam int LOST_AT = 500;
  localparam int LATER_AT = 750;

  // ---------------------------------------------------------------------------
  // Segment region errors
  // ---------------------------------------------------------------------------

  // Armed, the next read or write burst into the segment region is answered
  // SLVERR on its first line, and the next burst_reads read bursts on every
  // line
  int burst_reads = 0;
  bit arm_read = 1'b0;
  bit arm_write = 1'b0;
  bit [39:0] failed_lines[$];

  function automatic bit in_segment_region(bit [39:0] addr);
    return addr >= SEGMENT_BASE && addr < TIMER_BASE;
  endfunction

  always @(posedge h.clk) begin
    if (arm_read && h.m_axi_hbm_arvalid && h.m_axi_hbm_arready &&
        in_segment_region(h.m_axi_hbm_araddr)) begin
      h.hbm_inject_error(h.m_axi_hbm_araddr, 1'b0, 1);
      failed_lines.push_back(h.m_axi_hbm_araddr);
      arm_read = 1'b0;
    end
    if (burst_reads > 0 && h.m_axi_hbm_arvalid && h.m_axi_hbm_arready &&
        in_segment_region(h.m_axi_hbm_araddr)) begin
      for (int line = 0; line <= int'(h.m_axi_hbm_arlen); line++) begin
        h.hbm_inject_error(h.m_axi_hbm_araddr + 40'(64 * line), 1'b0, 1);
      end
      failed_lines.push_back(h.m_axi_hbm_araddr);
      burst_reads--;
    end
    if (arm_write && h.m_axi_hbm_awvalid && h.m_axi_hbm_awready &&
        in_segment_region(h.m_axi_hbm_awaddr)) begin
      h.hbm_inject_error(h.m_axi_hbm_awaddr, 1'b1, 1);
      failed_lines.push_back(h.m_axi_hbm_awaddr);
      arm_write = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Case
  // ---------------------------------------------------------------------------

  hd_ref_conn conns[$];

  // Scan point 100, [300, 700) held with a literal at 500, the gap filled,
  // the held range sent twice more as an unacknowledged sender does, then
  // [700, 900) with a literal at 750
  task automatic lost_hold(int number, bit failed_write);
    hd_ref_pkt ends = new();
    hd_ref_conn conn;
    bytes_t data = ref_filler(900);
    bytes_t lost = automaton.patterns[2];
    bytes_t later = automaton.patterns[3];
    foreach (lost[k]) data[LOST_AT+k] = lost[k];
    foreach (later[k]) data[LATER_AT+k] = later[k];
    ends.src = 128'(32'h0A70_0000 + number);
    ends.dst = 128'(32'h0A71_0001);
    ends.sport = 16'(36000 + number);
    ends.dport = 16'd8080;
    conn = new(ends, 32'h0300_0000 * (number + 1), 32'h5200_0000 + 32'(number));
    conns.push_back(conn);
    put(conn.syn());
    put(conn.syn_ack());
    put(conn.ack());
    put(conn.data_at(0, data[0:99], 0));
    settle(500);

    arm_write = failed_write;
    put(conn.data_at(0, data[HELD_FIRST:HELD_LAST-1], HELD_FIRST));
    settle(500);
    if (arm_write) sb.error($sformatf("connection %0d: no chunk write seen for the hold", number));
    arm_write = 1'b0;

    arm_read = !failed_write;
    put(conn.data_at(0, data[100:HELD_FIRST-1], 100));
    settle(500);
    if (arm_read) sb.error($sformatf("connection %0d: no read-back seen after the fill", number));
    arm_read = 1'b0;

    repeat (2) put(conn.data_at(0, data[HELD_FIRST:HELD_LAST-1], HELD_FIRST));
    put(conn.data_at(0, data[HELD_LAST:899], HELD_LAST));
    settle(500);
  endtask

  // A run of three held frames of 300, 600 and 900 bytes above a hole whose
  // first two read bursts fail on every line, while other flows go on
  task automatic lost_run(int number);
    hd_ref_pkt ends = new();
    hd_ref_pkt other = new();
    hd_ref_conn conn;
    bytes_t data = ref_filler(2100);
    ends.src = 128'(32'h0A70_0000 + number);
    ends.dst = 128'(32'h0A71_0001);
    ends.sport = 16'(36000 + number);
    ends.dport = 16'd8080;
    other.src = 128'(32'h0A72_0001);
    other.dst = 128'(32'h0A73_0001);
    other.sport = 16'd7000;
    other.dport = 16'd7001;
    conn = new(ends, 32'h0300_0000 * (number + 1), 32'h5200_0000 + 32'(number));
    conns.push_back(conn);
    put(conn.syn());
    put(conn.syn_ack());
    put(conn.ack());
    put(conn.data_at(0, data[300:599], 300));
    put(conn.data_at(0, data[600:1199], 600));
    put(conn.data_at(0, data[1200:2099], 1200));
    settle(500);

    burst_reads = 2;
    put(conn.data_at(0, data[0:299], 0));
    for (int n = 0; n < 8; n++) begin
      other.payload = ref_filler(200 + 50 * n);
      put(other.build());
    end
    settle(500);
    if (burst_reads != 0) sb.error("no read-back seen after the fill of the run");
    burst_reads = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  // One eviction record names the flow and the lost range, and the held
  // frame counts as dropped; the stream goes on above it
  function automatic void check_flow(hd_ref_conn conn, string what);
    hd_ref_desc desc = ref_parse(conn.syn(), cfg);
    bit [31:0] lost_start = conn.client_isn + 1 + HELD_FIRST;
    int records = 0;
    int named = 0;
    bit later_hit = 1'b0;
    foreach (sb.got_events[e]) begin
      hd_skip_range_t ranges[$];
      if (sb.got_events[e].hdr.kind != EVENT_EVICTION ||
          sb.got_events[e].hdr.flow_id != desc.flow_id) begin
        continue;
      end
      records++;
      hd_ref_seg::event_ranges(sb.got_events[e], ranges);
      foreach (ranges[r]) begin
        if (ranges[r].dir == 1'b0 && ranges[r].start_seq == lost_start &&
            int'(ranges[r].length) == HELD_LAST - HELD_FIRST) begin
          named++;
        end
      end
    end
    if (records != 1 || named != 1) begin
      sb.error($sformatf("%s: %0d eviction records of flow %08x, %0d name [%0d, %0d)", what,
                         records, desc.flow_id, named, HELD_FIRST, HELD_LAST));
    end
    foreach (sb.got_blocks[b]) begin
      if (sb.got_blocks[b].flow_id != desc.flow_id) continue;
      foreach (sb.got_blocks[b].pattern[i]) begin
        longint offset = longint'(sb.got_blocks[b].base) + sb.got_blocks[b].offset[i];
        if (sb.got_blocks[b].pattern[i] == 3) later_hit = 1'b1;
        if (offset >= HELD_FIRST && offset < HELD_LAST) begin
          sb.error($sformatf("%s: hit of pattern %0d at %0d in the lost range", what,
                             sb.got_blocks[b].pattern[i], offset));
        end
      end
    end
    if (!later_hit) sb.error($sformatf("%s: no hit above the lost range", what));
  endfunction

  // The run's failed bursts leave one eviction record for the flow
  function automatic void check_run(hd_ref_conn conn);
    hd_ref_desc desc = ref_parse(conn.syn(), cfg);
    int records = 0;
    foreach (sb.got_events[e]) begin
      if (sb.got_events[e].hdr.kind == EVENT_EVICTION &&
          sb.got_events[e].hdr.flow_id == desc.flow_id) begin
        records++;
      end
    end
    if (records != 1) begin
      sb.error($sformatf("failed run: %0d eviction records of flow %08x", records, desc.flow_id));
    end
  endfunction

  task automatic run();
    h.reset_dut();
    ref_start(10);

    lost_hold(0, 1'b0);
    lost_hold(1, 1'b1);
    lost_run(2);
    foreach (failed_lines[i]) sb.note($sformatf("line %010x answered SLVERR", failed_lines[i]));
    settle(1000);

    drain_rings();
    read_counters();
    check_flow(conns[0], "failed read-back");
    check_flow(conns[1], "failed chunk write");
    check_run(conns[2]);
    if (counters[CNT_RX_FRAMES] != h.rx_frames.size() ||
        counters[CNT_DROP_FRAMES] < 2 ||
        counters[CNT_TX_FRAMES] + counters[CNT_DROP_FRAMES] != counters[CNT_RX_FRAMES]) begin
      sb.error($sformatf("RX_FRAMES %0d, TX_FRAMES %0d, DROP_FRAMES %0d; every frame sent or counted as dropped, at least 2 dropped",
                         counters[CNT_RX_FRAMES], counters[CNT_TX_FRAMES],
                         counters[CNT_DROP_FRAMES]));
    end
    foreach (sb.got_events[e]) sb.note(hd_ref_scoreboard::event_text(sb.got_events[e]));
    sb.note($sformatf("%0d frames in, %0d out, ended at cycle %0d", h.rx_frames.size(),
                      h.tx_frames.size(), h.cycles));
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
