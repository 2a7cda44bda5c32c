// =============================================================================
// tb_top_line_rate.sv: preloaded flows at 100 Gb/s
// =============================================================================

`timescale 1ns / 1ps

bind hd_tb_harness hd_tb_preload u_preload (.clk(clk));

module tb_top_line_rate;
  hd_tb_harness #(
      .MAX_CYCLES(60_000_000)
  ) h ();

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_hbm_monitor.svh"
  `include "dv/top/tests/hd_table_test.svh"

  // The table is cleared at 2^10 buckets and then sized to the full 2^22,
  // because a clear at full size sweeps 2^18 fingerprint rows, one per
  // cycle. The preload writes every row of the full size in 128 cycles.
  localparam int CLEAR_BUCKET_BITS = 10;
  localparam int TABLE_BUCKET_BITS = 22;
  localparam int FLOW_BITS = 20;
  localparam int FLOWS = 1 << FLOW_BITS;
  localparam int MIN_FRAMES = 8000;
  localparam int IMIX_FRAMES = 3000;
  localparam int JUMBO_FRAMES = 150;
  localparam int TCP_FRAMES = 6000;
  localparam real TARGET_GBPS = 100.0;
  localparam real CLOCK_NS = 2.353;
  localparam int MAX_CONTEXT_READS = 64;

  // HBM read budget at 64 B frames: 128 B of context reads times 1.09 per
  // frame (Hiddenite-DPI Architecture, section 14)
  localparam real READ_BEATS_PER_FRAME = 2.0 * 1.09;

  hd_ref_conn    conns   [int];
  hd_ref_pkt     udp_ends[int];
  int            touched [  $];
  int            draw;

  // ---------------------------------------------------------------------------
  // Flows
  // ---------------------------------------------------------------------------

  // Flow numbers are drawn by an odd stride through all FLOWS, so no flow
  // comes twice and every frame is a context miss
  function automatic int next_flow(int want_tcp);
    forever begin
      int n = int'((32'(draw) * 32'd786_433 + 32'd12_345) & 32'(FLOWS - 1));
      draw++;
      if (preload.slot_of[n] < 0) continue;
      if (want_tcp >= 0 && preload.is_tcp(n) != bit'(want_tcp)) continue;
      return n;
    end
  endfunction

  function automatic bytes_t flow_frame(int n, int total);
    bit reverse = ($urandom_range(0, 3) == 0);
    bytes_t frame;
    if (preload.is_tcp(n)) begin
      if (!conns.exists(n)) begin
        hd_ref_flow flow = preload.context_of(n);
        conns[n] = new(preload.endpoints(n), flow.dirs[0].isn, flow.dirs[1].isn);
        conns[n].client_seq = flow.dirs[0].next_seq;
        conns[n].server_seq = flow.dirs[1].next_seq;
      end
      frame = conns[n].data(reverse, ref_filler(total - 54));
    end else begin
      hd_ref_pkt pkt;
      if (!udp_ends.exists(n)) udp_ends[n] = preload.endpoints(n);
      pkt = reverse ? udp_ends[n].reply() : udp_ends[n].clone();
      pkt.payload = ref_filler(total - 42);
      frame = pkt.build();
    end
    check_preload_key(n, frame);
    touched.push_back(n);
    return frame;
  endfunction

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  function automatic int frame_size(int kind);
    case (kind)
      0, 3:    return 60;
      1:       return ($urandom_range(0, 11) < 7) ? 60 : ($urandom_range(0, 4) < 4) ? 576 : 1500;
      default: return 9000;
    endcase
  endfunction

  // The rate taken is the wire bytes (frame, FCS, preamble and gap) accepted
  // over the arrival span. Arrival times fall on clock edges, so the span is
  // known to two clock periods and the target is checked to that resolution.
  task automatic measure(string name, int frames, int kind);
    longint stall_before = h.rx_stall_cycles;
    int out_before = h.tx_frames.size();
    int in_before = h.rx_frames.size();
    longint in_wire_bytes = 0;
    bit [31:0] pages;
    real in_ns;
    real in_gbps;
    real in_mpps;
    real resolution;
    real read_beats;
    real write_beats;
    real other_reads;

    hbm_phase_start();
    for (int n = 0; n < frames; n++) begin
      int want_tcp = (kind == 0) ? 0 : (kind == 3) ? 1 : -1;
      put(flow_frame(next_flow(want_tcp), frame_size(kind)));
    end
    wait_rx(400_000);
    settle(1000);
    hbm_phase_stop();
    h.csr_read(CSR_PAGES, pages);

    for (int i = in_before; i < h.rx_frames.size(); i++) begin
      in_wire_bytes += longint'(h.rx_frames[i].data.size()) + 24;
    end
    in_ns = (h.rx_frames.size() > in_before) ? real'(h.rx_frames[$].ts - h.rx_frames[in_before].ts)
        + real'(h.rx_frames[$].data.size() + 24) * 8.0 / TARGET_GBPS : 0.0;
    in_gbps = (in_ns > 0) ? 8.0 * real'(in_wire_bytes) / in_ns : 0.0;
    in_mpps = (in_ns > 0) ? 1.0e3 * real'(h.rx_frames.size() - in_before) / in_ns : 0.0;
    resolution = (in_ns > 0) ? TARGET_GBPS * 2.0 * CLOCK_NS / in_ns : 0.0;
    read_beats = real'(hbm_read_beats[0]) / real'(frames);
    other_reads = real'(hbm_read_beats[1] + hbm_read_beats[2] + hbm_read_beats[3]);
    write_beats = real'(hbm_write_beats) / real'(frames);

    $display("%s: %s: %0d frames in, %0d out, taken %0.2f Gb/s and %0.2f Mpps", h.test, name,
             h.rx_frames.size() - in_before, h.tx_frames.size() - out_before, in_gbps, in_mpps);
    $display("%s: %s: stall cycles %0d, peak outstanding context reads %0d, peak pages %0d",
             h.test, name, h.rx_stall_cycles - stall_before, hbm_context_peak, pages[31:16]);
    $display("%s: %s: HBM read beats %0.0fM/s (context %0.0fM/s, %0.2f per frame), write beats %0.0fM/s (%0.2f per frame)",
             h.test, name, (read_beats + other_reads / real'(frames)) * in_mpps,
             read_beats * in_mpps, read_beats, write_beats * in_mpps, write_beats);

    if (h.rx_stall_cycles != stall_before) begin
      sb.error($sformatf("%s: ingress stalled %0d cycles", name, h.rx_stall_cycles - stall_before));
    end
    if (h.tx_frames.size() - out_before != frames) begin
      sb.error($sformatf("%s: %0d of %0d frames left", name, h.tx_frames.size() - out_before,
                         frames));
    end
    if (in_gbps < TARGET_GBPS - resolution) begin
      sb.error($sformatf("%s: %0.2f Gb/s taken, below the %0.0f Gb/s target", name, in_gbps,
                         TARGET_GBPS));
    end
    if (hbm_context_peak > MAX_CONTEXT_READS) begin
      sb.error($sformatf("%s: %0d context reads outstanding, above %0d", name, hbm_context_peak,
                         MAX_CONTEXT_READS));
    end
    if (kind == 3) begin
      if (other_reads != 0) begin
        sb.error($sformatf("%s: %0.0f HBM read beats other than context reads", name,
                           other_reads));
      end
      if (read_beats > READ_BEATS_PER_FRAME) begin
        sb.error($sformatf("%s: %0.2f context read beats per frame, budget %0.2f", name,
                           read_beats, READ_BEATS_PER_FRAME));
      end
    end
  endtask

  task automatic run();
    h.reset_dut();
    cfg = new();
    ref_start(CLEAR_BUCKET_BITS, 1'b0);
    resize_table(TABLE_BUCKET_BITS);
    preload_records(FLOWS, 1'b0, 8, 0);
    h.csr_write(CSR_CTRL, 32'd1);
    cfg.enable = 1'b1;

    h.rx_line_rate = 1'b1;
    measure("64 B UDP frames, every frame a context miss", MIN_FRAMES, 0);
    measure("IMIX", IMIX_FRAMES, 1);
    measure("9,000 B frames", JUMBO_FRAMES, 2);
    measure("64 B TCP frames with payload", TCP_FRAMES, 3);
    h.rx_line_rate = 1'b0;

    model_preloaded(touched);
    ref_check();
    if (counters[CNT_CELL_HITS] != 0) begin
      sb.error($sformatf("%0d lookups joined a resident cell, every frame should miss",
                         counters[CNT_CELL_HITS]));
    end
    ref_finish();
  endtask

  initial run();
endmodule
