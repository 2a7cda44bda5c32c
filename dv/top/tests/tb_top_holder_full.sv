// =============================================================================
// tb_top_holder_full.sv: more holding flows than the holder table has entries
// =============================================================================

`timescale 1ns / 1ps

bind hd_tb_harness hd_tb_preload u_preload (.clk(clk));

module tb_top_holder_full;
  hd_tb_harness #(.MAX_CYCLES(20_000_000)) h ();

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_table_test.svh"
  `include "dv/top/tests/hd_reasm_test.svh"

  // The holder table has 16,384 entries. The first preloaded flow holds 70
  // chunks in one run, so once the table is full the next new holder evicts
  // it, and every new holder after that finds only holders of one chunk and
  // is dropped.
  localparam int CLEAR_BUCKET_BITS = 10;
  localparam int TABLE_BUCKET_BITS = 15;
  localparam int HOLDER_ENTRIES = 16_384;
  localparam int EXTRA = 200;
  localparam int PRELOADED = HOLDER_ENTRIES + EXTRA + 300;
  localparam int BIG_FRAMES = 70;
  localparam int FRAME_PAYLOAD = 200;

  function automatic bytes_t held_segment(int n, int offset, int length);
    hd_ref_flow flow = preload.context_of(n);
    hd_ref_conn conn = new(preload.endpoints(n), flow.dirs[0].isn, flow.dirs[1].isn);
    return conn.segment(0, 8'h18, ref_filler(length), flow.dirs[0].next_seq + 32'(offset),
                        flow.dirs[1].next_seq);
  endfunction

  task automatic run();
    string no_lines[$];
    int flows[$];
    int evictions = 0;
    bit [31:0] big_id;

    h.reset_dut();
    ref_start(CLEAR_BUCKET_BITS, 1'b0);
    resize_table(TABLE_BUCKET_BITS);
    preload_records(PRELOADED, 1'b1, 0, 0);
    if (preload.placed.size() < HOLDER_ENTRIES + EXTRA) sb.error("too few flows preloaded");
    for (int i = 0; i < HOLDER_ENTRIES + EXTRA && i < preload.placed.size(); i++) begin
      flows.push_back(preload.placed[i]);
    end
    big_id = preload.describe(flows[0]).flow_id;
    model_preloaded(flows);
    h.csr_write(CSR_CTRL, 32'd1);
    cfg.enable = 1'b1;

    // The large holder first, then one 62 B segment of every other flow
    // The large holder's frames come 30 cycles apart, so that its cell
    // stays below the reference cap
    for (int f = 0; f < BIG_FRAMES; f++) begin
      put(held_segment(flows[0], 100 + f * FRAME_PAYLOAD, FRAME_PAYLOAD));
      h.wait_cycles(30);
    end
    wait_rx();
    h.rx_line_rate = 1'b1;
    for (int i = 1; i < flows.size(); i++) put(held_segment(flows[i], 100, 8));
    wait_rx(2_000_000);
    h.rx_line_rate = 1'b0;
    settle(2000, 2_000_000);

    reasm_check(no_lines, 1'b1);
    foreach (sb.got_events[e]) begin
      if (sb.got_events[e].hdr.kind != EVENT_EVICTION) continue;
      evictions++;
      if (sb.got_events[e].hdr.flow_id != big_id) begin
        sb.error($sformatf("eviction record of flow %08x, not of the large holder",
                           sb.got_events[e].hdr.flow_id));
      end
    end
    $display("%s: %0d holding flows offered, HELD_SEGMENTS %0d, HELD_DROPS %0d, %0d eviction records, %0d frames refused by the block, peak %0d held chunks (model), stall cycles %0d",
             h.test, flows.size(), counters[CNT_HELD_SEGMENTS], counters[CNT_HELD_DROPS], evictions,
             model.seg.refusals, model.seg.peak_chunks, h.rx_stall_cycles);
    if (evictions != 1) sb.error($sformatf("%0d eviction records, one expected", evictions));
    if (counters[CNT_HELD_DROPS] == 0) sb.error("no segment dropped with the holder table full");
    if (counters[CNT_HELD_SEGMENTS] > longint'(HOLDER_ENTRIES + BIG_FRAMES)) begin
      sb.error($sformatf("HELD_SEGMENTS %0d, more than the table's %0d holders allow",
                         counters[CNT_HELD_SEGMENTS], HOLDER_ENTRIES));
    end
    // Every offered segment is held or refused, and the store refuses only
    // once its holder table is full
    if (counters[CNT_HELD_SEGMENTS] + counters[CNT_HELD_DROPS] != longint'(BIG_FRAMES + flows.size() - 1)) begin
      sb.error($sformatf("HELD_SEGMENTS %0d + HELD_DROPS %0d, %0d segments offered",
                         counters[CNT_HELD_SEGMENTS], counters[CNT_HELD_DROPS],
                         BIG_FRAMES + flows.size() - 1));
    end
    if (counters[CNT_HELD_DROPS] != 0 && counters[CNT_HELD_SEGMENTS] < longint'(HOLDER_ENTRIES)) begin
      sb.error($sformatf("HELD_DROPS %0d with %0d segments held, below the table's %0d holders",
                         counters[CNT_HELD_DROPS], counters[CNT_HELD_SEGMENTS], HOLDER_ENTRIES));
    end
    if (h.rx_stall_cycles != 0) sb.error("ingress stalled");
    ref_finish();
  endtask

  initial run();
endmodule
