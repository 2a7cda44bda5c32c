// =============================================================================
// tb_top_ret_both.sv: 64 B payload both ways, retained, at line rate
// =============================================================================

`timescale 1ns / 1ps

bind hd_tb_harness hd_tb_preload u_preload (.clk(clk));

module tb_top_ret_both;
  hd_tb_harness #(.MAX_CYCLES(4_000_000)) h ();

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_ret_test.svh"
  `include "dv/top/tests/hd_hbm_monitor.svh"
  `include "dv/top/tests/hd_table_test.svh"

  localparam int TABLE_BUCKET_BITS = 12;
  localparam int FLOWS = 4096;
  localparam int ACTIVE = 1000;
  localparam int ROUNDS = 6;
  localparam int FRAMES = ACTIVE * ROUNDS;
  localparam int PAYLOAD = 6;
  localparam int MIRROR_EVERY = 8;
  localparam real TARGET_GBPS = 100.0;
  localparam real CLOCK_NS = 2.353;

  hd_ref_conn        conns      [ACTIVE];
  int                numbers    [ACTIVE];
  bit         [31:0] acked      [ACTIVE][2];
  int                touched    [$];
  int                both_frames = 0;
  int                flow_of_id [int];
  int                round_of_id[int];

  // ---------------------------------------------------------------------------
  // Flows and frames
  // ---------------------------------------------------------------------------

  // Preloaded TCP flows drawn once each by an odd stride, started from their
  // stored sequence numbers
  task automatic pick_flows();
    int draw = 0;
    for (int f = 0; f < ACTIVE; f++) begin
      forever begin
        int n = int'((32'(draw) * 32'd2_654_435 + 32'd29) & 32'(FLOWS - 1));
        draw++;
        if (preload.slot_of[n] >= 0) begin
          hd_ref_flow flow = preload.context_of(n);
          numbers[f] = n;
          conns[f] = new(preload.endpoints(n), flow.dirs[0].isn, flow.dirs[1].isn);
          conns[f].client_seq = flow.dirs[0].next_seq;
          conns[f].server_seq = flow.dirs[1].next_seq;
          acked[f][0] = conns[f].server_seq;
          acked[f][1] = conns[f].client_seq;
          touched.push_back(n);
          break;
        end
      end
    end
  endtask

  // Six payload bytes that also acknowledge every byte the other end has
  // sent, so each frame after a flow's first appends to one span and frees
  // the other
  function automatic bytes_t both_frame(int f, bit from_server);
    bit [31:0] other_seq = from_server ? conns[f].client_seq : conns[f].server_seq;
    bytes_t frame;
    if (other_seq != acked[f][from_server]) both_frames++;
    acked[f][from_server] = other_seq;
    frame = conns[f].data(from_server, ref_filler(PAYLOAD));
    check_preload_key(numbers[f], frame);
    return frame;
  endfunction

  // Every round visits each flow once in a new order, so a flow comes back
  // after 1 to about 2 x ACTIVE frames, sometimes to its resident cell
  task automatic send_rounds();
    int order[$];
    for (int f = 0; f < ACTIVE; f++) order.push_back(f);
    for (int r = 0; r < ROUNDS; r++) begin
      order.shuffle();
      foreach (order[k]) begin
        flow_of_id[next_id]  = order[k];
        round_of_id[next_id] = r;
        put(both_frame(order[k], r[0]));
      end
    end
  endtask

  // The first frame of each flow that did not leave, for the failure report
  function automatic void report_first_drops();
    bit left[int];
    bit seen[int];
    int per_round[ROUNDS];
    string text = "";
    string rounds = "";
    foreach (h.tx_frames[i]) left[h.tx_frames[i].id] = 1'b1;
    foreach (h.rx_frames[i]) begin
      int id = h.rx_frames[i].id;
      int f;
      if (left.exists(id) || !flow_of_id.exists(id)) continue;
      f = flow_of_id[id];
      if (seen.exists(f)) continue;
      seen[f] = 1'b1;
      per_round[round_of_id[id]]++;
      if (seen.size() <= 4) begin
        text = {text, $sformatf(" %0d (round %0d, ts %0d)", id, round_of_id[id],
                                h.rx_frames[i].ts)};
      end
    end
    if (seen.size() == 0) return;
    foreach (per_round[r]) rounds = {rounds, $sformatf(" %0d", per_round[r])};
    sb.note($sformatf("%0d flows lost a frame, first drops by round%s, earliest frames%s", seen.size(),
                      rounds, text));
  endfunction

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  task automatic run();
    longint stall_before;
    int in_first;
    int out_before;
    longint wire_bytes = 0;
    real in_ns;
    real gbps;
    real mpps;
    real resolution;
    real per_second;

    h.reset_dut();
    cfg = new();
    retain_setup(RETAIN_WINDOW_MAX, 1 << 20, 0);
    ref_start(TABLE_BUCKET_BITS, 1'b0);
    preload_records(FLOWS, 1'b1, MIRROR_EVERY, 0);
    h.csr_write(CSR_CTRL, 32'd1);
    cfg.enable   = 1'b1;
    model.retain = retain_model(RETAIN_WINDOW_MAX, 1 << 20);
    pick_flows();

    // Rounds at line rate
    stall_before = h.rx_stall_cycles;
    in_first = h.rx_frames.size();
    out_before = h.tx_frames.size();
    hbm_phase_start();
    h.rx_line_rate = 1'b1;
    send_rounds();
    wait_rx(400_000);
    h.rx_line_rate = 1'b0;
    settle(1000);
    hbm_phase_stop();

    // Rate over the arrival span, to two clock periods
    for (int i = in_first; i < h.rx_frames.size(); i++) begin
      wire_bytes += longint'(h.rx_frames[i].data.size()) + 24;
    end
    in_ns = real'(h.rx_frames[$].ts - h.rx_frames[in_first].ts) +
        real'(h.rx_frames[$].data.size() + 24) * 8.0 / TARGET_GBPS;
    gbps = 8.0 * real'(wire_bytes) / in_ns;
    mpps = 1.0e3 * real'(h.rx_frames.size() - in_first) / in_ns;
    resolution = TARGET_GBPS * 2.0 * CLOCK_NS / in_ns;
    per_second = 1.0e3 / in_ns;

    $display("%s: %0d frames in, %0d out, %0d append and acknowledge, taken %0.2f Gb/s and %0.2f Mpps",
             h.test, h.rx_frames.size() - in_first, h.tx_frames.size() - out_before,
             both_frames, gbps, mpps);
    $display("%s: stall cycles %0d, peak outstanding context reads %0d", h.test,
             h.rx_stall_cycles - stall_before, hbm_context_peak);
    $display("%s: HBM read beats %0.0fM/s (context %0.0fM/s, table %0.0fM/s, segment %0.0fM/s, timer %0.0fM/s), write beats %0.0fM/s",
             h.test,
             real'(hbm_read_beats[0] + hbm_read_beats[1] + hbm_read_beats[2] + hbm_read_beats[3])
                 * per_second,
             real'(hbm_read_beats[0]) * per_second, real'(hbm_read_beats[1]) * per_second,
             real'(hbm_read_beats[2]) * per_second, real'(hbm_read_beats[3]) * per_second,
             real'(hbm_write_beats) * per_second);

    if (h.rx_stall_cycles != stall_before) begin
      sb.error($sformatf("ingress stalled %0d cycles", h.rx_stall_cycles - stall_before));
    end
    if (h.tx_frames.size() - out_before != FRAMES) begin
      sb.error($sformatf("%0d of %0d frames left", h.tx_frames.size() - out_before, FRAMES));
    end
    if (gbps < TARGET_GBPS - resolution) begin
      sb.error($sformatf("%0.2f Gb/s taken, below the %0.0f Gb/s target", gbps, TARGET_GBPS));
    end

    // Outcomes against the model, with the retained-copy counters
    model_preloaded(touched);
    ret_check();
    sb.note($sformatf("cell hits %0d, retained pages peak %0d in the model, %0d frames dropped",
                      counters[CNT_CELL_HITS], model.retain.peak_pages,
                      counters[CNT_DROP_FRAMES]));
    if (counters[CNT_DROP_FRAMES] != 0) begin
      sb.error($sformatf("DROP_FRAMES %0d", counters[CNT_DROP_FRAMES]));
    end
    report_first_drops();
    ref_finish();
  endtask

  initial run();
endmodule
