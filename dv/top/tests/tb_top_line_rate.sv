// =============================================================================
// tb_top_line_rate.sv: established flows at 100 Gb/s, full-size table
// =============================================================================

`timescale 1ns / 1ps

module tb_top_line_rate;
  hd_tb_harness #(
      .TABLE_BUCKET_BITS(22),
      .MAX_CYCLES       (60_000_000)
  ) h ();

  `include "dv/top/tests/hd_ref_test.svh"

  localparam int FLOWS = 2048;
  localparam int MIN_FRAMES = 3000;
  localparam int IMIX_FRAMES = 1500;
  localparam int JUMBO_FRAMES = 150;
  localparam real TARGET_GBPS = 100.0;
  localparam real MARGIN = 0.99;

  hd_ref_pkt flows         [FLOWS];
  int        tx_seen = 0;
  realtime   tx_first;
  realtime   tx_last;
  longint    tx_wire_bytes;

  // Egress frames and their wire size (frame, FCS, preamble and gap)
  always @(posedge h.clk) begin
    while (tx_seen < h.tx_frames.size()) begin
      if (tx_wire_bytes == 0) tx_first = $realtime;
      tx_last = $realtime;
      tx_wire_bytes += longint'(h.tx_frames[tx_seen].data.size() + 24);
      tx_seen++;
    end
  end

  function automatic bytes_t flow_frame(int flow, int total);
    hd_ref_pkt pkt = flows[flow].clone();
    pkt.payload = ref_filler(total - 42);
    return pkt.build();
  endfunction

  // The target is the rate the block takes on ingress (accepted wire bytes
  // over the arrival span); the egress rate includes the scan latency of the
  // last frames and is printed for reference
  task automatic measure(string name, int frames, int size_kind);
    longint stall_before = h.rx_stall_cycles;
    int out_before = h.tx_frames.size();
    int in_before = h.rx_frames.size();
    longint in_wire_bytes = 0;
    bit [31:0] pages;
    real in_ns;
    real in_gbps;
    real in_mpps;
    real out_gbps;
    tx_wire_bytes = 0;
    h.hbm_peak_outstanding_reads = 0;
    for (int n = 0; n < frames; n++) begin
      int total;
      int flow;
      case (size_kind)
        0: total = 60;
        1: total = ($urandom_range(0, 11) < 7) ? 60 : ($urandom_range(0, 4) < 4) ? 576 : 1500;
        default: total = 9000;
      endcase
      flow = (size_kind == 0) ? n % FLOWS : $urandom_range(0, FLOWS - 1);
      put(flow_frame(flow, total));
    end
    settle(3000);
    h.csr_read(CSR_PAGES, pages);

    for (int i = in_before; i < h.rx_frames.size(); i++) begin
      in_wire_bytes += longint'(h.rx_frames[i].data.size() + 24);
    end
    in_ns = (h.rx_frames.size() > in_before) ? real'(h.rx_frames[$].ts - h.rx_frames[in_before].ts)
        + real'(h.rx_frames[$].data.size() + 24) * 8.0 / TARGET_GBPS : 0.0;
    in_gbps = (in_ns > 0) ? 8.0 * real'(in_wire_bytes) / in_ns : 0.0;
    in_mpps = (in_ns > 0) ? 1.0e3 * real'(h.rx_frames.size() - in_before) / in_ns : 0.0;
    out_gbps = (tx_last > tx_first) ? 8.0 * real'(tx_wire_bytes) / (tx_last - tx_first) : 0.0;
    // One literal per format, because the simulator takes a concatenated
    // format as a plain string
    $display("%s: %s: %0d frames in, %0d out, taken %0.1f Gb/s and %0.2f Mpps, egress %0.1f Gb/s",
             h.test, name, h.rx_frames.size() - in_before, h.tx_frames.size() - out_before,
             in_gbps, in_mpps, out_gbps);
    $display("%s: %s: stall cycles %0d, peak outstanding reads %0d, peak pages %0d", h.test, name,
             h.rx_stall_cycles - stall_before, h.hbm_peak_outstanding_reads, pages[31:16]);
    if (h.rx_stall_cycles != stall_before) begin
      sb.error($sformatf("%s: ingress stalled %0d cycles", name, h.rx_stall_cycles - stall_before));
    end
    if (h.tx_frames.size() - out_before != frames) begin
      sb.error($sformatf("%s: %0d of %0d frames left", name, h.tx_frames.size() - out_before,
                         frames));
    end
    if (in_gbps < TARGET_GBPS * MARGIN) begin
      sb.error($sformatf("%s: %0.1f Gb/s taken, below the %0.0f Gb/s target", name, in_gbps,
                         TARGET_GBPS));
    end
  endtask

  task automatic run();
    h.reset_dut();
    ref_start(22);

    // The flows are inserted by traffic: a UDP flow gets its record at its
    // first write-back, and the fingerprints that find it are on chip
    for (int f = 0; f < FLOWS; f++) begin
      flows[f] = new();
      flows[f].src = 128'(32'h0B00_0000 + f);
      flows[f].dst = 128'(32'h0C00_0001);
      flows[f].sport = 16'(1024 + f);
      flows[f].dport = 16'd4791;
      put(flow_frame(f, 60));
    end
    settle(3000);

    h.rx_line_rate = 1'b1;
    measure("64 B frames, every frame a context miss", MIN_FRAMES, 0);
    measure("IMIX", IMIX_FRAMES, 1);
    measure("9,000 B frames", JUMBO_FRAMES, 2);
    h.rx_line_rate = 1'b0;

    ref_check();
    ref_finish();
  endtask

  initial run();
endmodule
