// =============================================================================
// tb_top_seg_shrink.sv: segment region cut below the chunks in use
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_seg_shrink;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(3_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_reasm_test.svh"

  // 48 holds of 1,400 bytes take six chunks each, 288 in all, above the
  // 256 chunks of the cut region
  localparam int FIRST_CHUNKS = 4096;
  localparam int CUT_CHUNKS = 256;
  localparam int CONNECTIONS = 48;
  localparam int LATER_HOLDS = 8;
  localparam int HELD_BYTES = 1400;
  localparam int CHUNK_BYTES = 256;

  // ---------------------------------------------------------------------------
  // Segment region writes
  // ---------------------------------------------------------------------------

  int region_chunks = FIRST_CHUNKS;
  int writes_in = 0;
  int writes_out = 0;
  int highest_chunk = -1;
  bit [39:0] first_out = '0;

  int chunk;

  always @(posedge h.clk) begin
    if (h.rst_n && h.m_axi_hbm_awvalid && h.m_axi_hbm_awready &&
        h.m_axi_hbm_awaddr >= SEGMENT_BASE && h.m_axi_hbm_awaddr < TIMER_BASE) begin
      chunk = int'((h.m_axi_hbm_awaddr - SEGMENT_BASE) / CHUNK_BYTES);
      if (chunk > highest_chunk) highest_chunk = chunk;
      if (chunk < region_chunks) begin
        writes_in++;
      end else begin
        if (writes_out == 0) first_out = h.m_axi_hbm_awaddr;
        writes_out++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Connections
  // ---------------------------------------------------------------------------

  hd_ref_conn conns[CONNECTIONS];
  bytes_t streams[CONNECTIONS];

  task automatic send(int c, int first, int last);
    put(conns[c].data_at(0, streams[c][first:last-1], first));
  endtask

  task automatic open_all();
    foreach (conns[c]) begin
      hd_ref_pkt ends = new();
      bytes_t literal = automaton.patterns[c%4];
      ends.src = 128'(32'h0AB0_0000 + c);
      ends.dst = 128'(32'h0AB1_0001);
      ends.sport = 16'(37000 + c);
      ends.dport = 16'd443;
      conns[c] = new(ends, 32'h0110_0000 * (c + 1), 32'h4400_0000 + 32'(c));
      streams[c] = ref_filler(3300);
      foreach (literal[k]) streams[c][1000+k] = literal[k];
      foreach (literal[k]) streams[c][2500+k] = literal[k];
      put(conns[c].syn());
      put(conns[c].syn_ack());
      put(conns[c].ack());
      send(c, 0, 100);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  task automatic run();
    string no_lines[$];
    bit [31:0] chunks;
    h.reset_dut();
    h.wait_cycles(4);
    h.csr_write(REG_SEGMENT_CHUNKS, FIRST_CHUNKS);
    h.csr_write(REG_SEGMENT_WATERMARK, 0);
    ref_start(10);

    open_all();
    foreach (conns[c]) send(c, 300, 300 + HELD_BYTES);
    settle(1000);
    sb.note($sformatf("%0d chunk writes before the cut, highest chunk %0d", writes_in,
                      highest_chunk));
    if (highest_chunk < CUT_CHUNKS) begin
      sb.error($sformatf("highest chunk %0d before the cut, the case needs %0d or above",
                         highest_chunk, CUT_CHUNKS));
    end

    // Cut with chunks above the new size held
    h.csr_write(REG_SEGMENT_CHUNKS, CUT_CHUNKS);
    h.csr_read(REG_SEGMENT_CHUNKS, chunks);
    if (chunks != CUT_CHUNKS) sb.error($sformatf("SEGMENT_CHUNKS reads %0d", chunks));
    region_chunks = CUT_CHUNKS;
    writes_in = 0;

    // Holes filled, then new holds above them
    foreach (conns[c]) send(c, 100, 300);
    settle(1000);
    for (int c = 0; c < LATER_HOLDS; c++) send(c, 1800, 1800 + HELD_BYTES);
    settle(1000);
    for (int c = 0; c < LATER_HOLDS; c++) send(c, 300 + HELD_BYTES, 1800);
    settle(1000);

    reasm_check(no_lines);
    if (writes_in == 0) sb.error("no segment region write after the cut");
    if (writes_out != 0) begin
      sb.error($sformatf("%0d of %0d segment region writes after the cut past chunk %0d, first at %010x",
                         writes_out, writes_in + writes_out, CUT_CHUNKS, first_out));
    end
    sb.note($sformatf("%0d segment region writes after the cut, %0d outside, ended at cycle %0d",
                      writes_in + writes_out, writes_out, h.cycles));
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
