// =============================================================================
// tb_top_ret_flood.sv: 64 B retransmission flood beside line-rate traffic
// =============================================================================

`timescale 1ns / 1ps

bind hd_tb_harness hd_tb_preload u_preload (.clk(clk));

module tb_top_ret_flood;
  hd_tb_harness #(.MAX_CYCLES(6_000_000)) h ();

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_ret_test.svh"
  `include "dv/top/tests/hd_hbm_monitor.svh"
  `include "dv/top/tests/hd_table_test.svh"

  // Use case 1 at 64 B frames, each frame a context miss, with every second
  // frame a 64 B retransmission of an attack connection. Half of the
  // retransmissions change one byte.
  localparam int TABLE_BUCKET_BITS = 12;
  localparam int FLOWS = 4096;
  localparam int ATTACKERS = 64;
  localparam int ATTACK_BYTES = 4000;
  localparam int FRAMES = 1500;
  localparam int FLOOD_PAYLOAD = 6;
  localparam int MAX_CONTEXT_READS = 64;

  // Context reads must end within this time of the last arrival
  localparam longint CONTEXT_LAG_NS = 2000;

  hd_ref_conn attackers       [ATTACKERS];
  bytes_t     attack_data     [ATTACKERS];
  int         flood_change    [int];
  int         draw;
  int         touched         [        $];
  longint     last_context_ns;

  always @(posedge h.clk) begin
    if (h.m_axi_hbm_rvalid && h.m_axi_hbm_rready && h.m_axi_hbm_rlast &&
        h.m_axi_hbm_rid[7:6] == HBM_SOURCE_CONTEXT) begin
      last_context_ns = longint'(h.time_ns);
    end
  end

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------

  // Preloaded UDP flows, each drawn once by an odd stride
  function automatic bytes_t use_case_frame();
    forever begin
      int n = int'((32'(draw) * 32'd2_654_435 + 32'd17) & 32'(FLOWS - 1));
      draw++;
      if (preload.slot_of[n] < 0 || preload.is_tcp(n)) continue;
      begin
        hd_ref_pkt pkt = preload.endpoints(n);
        bytes_t frame;
        pkt.payload = ref_filler(60 - 42);
        frame = pkt.build();
        check_preload_key(n, frame);
        touched.push_back(n);
        return frame;
      end
    end
  endfunction

  function automatic bytes_t flood_frame(int attacker, bit change);
    hd_ref_conn conn = attackers[attacker];
    int first = $urandom_range(0, ATTACK_BYTES - FLOOD_PAYLOAD - 2);
    bytes_t payload;
    for (int i = 0; i < FLOOD_PAYLOAD; i++) payload.push_back(attack_data[attacker][first+i]);
    if (change) payload[$urandom_range(0, FLOOD_PAYLOAD-1)] ^= 8'h01;
    return conn.segment(0, 8'h18, payload, conn.client_isn + 1 + 32'(first), conn.server_isn + 1);
  endfunction

  task automatic open_attackers();
    for (int a = 0; a < ATTACKERS; a++) begin
      hd_ref_pkt pkt = new();
      pkt.src = 128'(32'h0AA0_0000 + a);
      pkt.dst = 128'(32'h0AA1_0000 + a);
      pkt.sport = 16'(30000 + a);
      pkt.dport = 16'd80;
      attackers[a] = new(pkt, $urandom, $urandom);
      attack_data[a] = ref_filler(ATTACK_BYTES);
      put(attackers[a].syn());
      put(attackers[a].syn_ack());
      put(attackers[a].ack());
    end
    for (int a = 0; a < ATTACKERS; a++) put(attackers[a].data(0, attack_data[a]));
  endtask

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------

  // A flood frame that did not leave was refused by a busy store, a
  // comparison or the reference cap, all without a state change, so the
  // model takes it as an open drop. Its conflict alert, if any, is checked
  // by count.
  task automatic run_model(ref int dropped, ref int changed_left);
    bit left[int];
    foreach (h.tx_frames[i]) left[h.tx_frames[i].id] = 1'b1;
    dropped = 0;
    changed_left = 0;
    foreach (h.rx_frames[i]) begin
      hd_frame frame = h.rx_frames[i];
      if (flood_change.exists(frame.id) && !left.exists(frame.id)) begin
        hd_ref_expect open_drop = new();
        open_drop.id = frame.id;
        open_drop.ts = longint'(frame.ts);
        open_drop.data = frame.data;
        open_drop.flow = ref_parse(frame.data, cfg).key_text;
        open_drop.any_outcome = 1'b1;
        open_drop.note = "flood frame refused";
        model.count(CNT_RX_FRAMES);
        model.count(CNT_RX_BYTES, 64'(frame.data.size()));
        model.count(CNT_LOOKUPS);
        model.open_frames++;
        model.open_bytes += 64'(frame.data.size());
        model.expects.push_back(open_drop);
        dropped++;
      end else begin
        if (flood_change.exists(frame.id) && flood_change[frame.id] != 0) changed_left++;
        void'(model.process(frame));
      end
    end
  endtask

  // The block's conflict alerts of the flood are taken from the written
  // events, and each must belong to a changed frame that was refused
  function automatic int take_flood_alerts(int changed_dropped);
    bit [31:0] attacker_ids[bit [31:0]];
    hd_event_t kept[$];
    int alerts = 0;
    foreach (attackers[a]) attacker_ids[ref_parse(attackers[a].ack(), cfg).flow_id] = 1;
    foreach (sb.got_events[i]) begin
      if (sb.got_events[i].hdr.kind == EVENT_ALERT && sb.got_events[i].hdr.reason ==
          ALERT_CONFLICT && attacker_ids.exists(
              sb.got_events[i].hdr.flow_id
          )) begin
        alerts++;
      end else begin
        kept.push_back(sb.got_events[i]);
      end
    end
    sb.got_events = kept;
    if (alerts > changed_dropped) begin
      sb.error($sformatf(
               "%0d conflict alerts for %0d refused changed frames", alerts, changed_dropped));
    end
    return alerts;
  endfunction

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  task automatic run();
    longint stall_before;
    int dropped;
    int changed_left;
    int changed_sent = 0;
    int changed_dropped = 0;
    int alerts;
    int in_first;
    real in_ns;
    real read_beats;
    bit [31:0] pages;

    h.reset_dut();
    cfg = new();
    retain_setup(RETAIN_WINDOW_MAX, 1 << 20, 0);
    ref_start(TABLE_BUCKET_BITS, 1'b0);
    preload_records(FLOWS, 1'b0, 0, 0);
    h.csr_write(CSR_CTRL, 32'd1);
    cfg.enable   = 1'b1;
    model.retain = retain_model(RETAIN_WINDOW_MAX, 1 << 20);

    // Attack connections with 4,000 unacknowledged bytes each
    open_attackers();
    settle(3000);

    // The flood beside use case 1
    stall_before = h.rx_stall_cycles;
    in_first = h.rx_frames.size();
    hbm_phase_start();
    h.rx_line_rate = 1'b1;
    for (int n = 0; n < FRAMES; n++) begin
      bit change = (n % 2 == 1);
      hd_frame flood = frame_of(flood_frame(n % ATTACKERS, change));
      put(use_case_frame());
      flood_change[flood.id] = change;
      h.send(flood);
      if (change) changed_sent++;
    end
    wait_rx(400_000);
    h.rx_line_rate = 1'b0;
    settle(3000);
    hbm_phase_stop();
    h.csr_read(CSR_PAGES, pages);

    // Rate and reads. The attack flows miss their cells too and some of
    // them sit in their second bucket, so the beats per frame are printed
    // and not held to the budget of random flows.
    in_ns = real'(h.rx_frames[$].ts - h.rx_frames[in_first].ts);
    read_beats = real'(hbm_read_beats[0]) / real'(2 * FRAMES);
    sb.note($sformatf(
            "%0d frames in %0.0f ns (%0.1f Mpps), stall cycles %0d, peak context reads %0d",
            2 * FRAMES,
            in_ns,
            1.0e3 * real'(2 * FRAMES) / in_ns,
            h.rx_stall_cycles - stall_before,
            hbm_context_peak
            ));
    sb.note($sformatf(
            "context read beats %0.2f per frame, segment read beats %0d, last context read %0d ns after the last arrival",
            read_beats,
            hbm_read_beats[2],
            last_context_ns - longint'(h.rx_frames[$].ts)
            ));
    if (h.rx_stall_cycles != stall_before) begin
      sb.error($sformatf("ingress stalled %0d cycles", h.rx_stall_cycles - stall_before));
    end
    if (hbm_context_peak > MAX_CONTEXT_READS) begin
      sb.error($sformatf(
               "%0d context reads outstanding, above %0d", hbm_context_peak, MAX_CONTEXT_READS));
    end
    if (last_context_ns - longint'(h.rx_frames[$].ts) > CONTEXT_LAG_NS) begin
      sb.error($sformatf(
               "context reads ended %0d ns after the last arrival, limit %0d",
               last_context_ns - longint'(h.rx_frames[$].ts),
               CONTEXT_LAG_NS
               ));
    end

    // Outcomes: every frame of use case 1 leaves, no changed copy leaves,
    // and every refused flood frame is counted
    model_preloaded(touched);
    run_model(dropped, changed_left);
    foreach (h.rx_frames[i]) begin
      int id = h.rx_frames[i].id;
      if (flood_change.exists(id) && flood_change[id] != 0) changed_dropped++;
    end
    changed_dropped -= changed_left;

    // The rings are read here, before ref_compare reads them again, so that
    // the flood's alerts can be taken out of the written events
    drain_rings();
    alerts = take_flood_alerts(changed_dropped);
    model.count(CNT_ALERTS, alerts);
    model.retain.counters[INDEX_RETAIN_CONFLICTS-INDEX_RETAIN_WINDOW_DROPS] += alerts;
    ref_compare();
    check_retain_counters(1'b1);
    sb.note($sformatf(
            "flood: %0d sent, %0d refused (%0d busy, %0d at the reference cap, %0d conflicts), %0d changed copies left",
            FRAMES,
            dropped,
            retain_counters[INDEX_RETAIN_BUSY_DROPS-INDEX_RETAIN_WINDOW_DROPS],
            counters[CNT_REF_CAP_DROPS],
            alerts,
            changed_left
            ));
    if (changed_left != 0) sb.error($sformatf("%0d changed copies left the block", changed_left));
    if (retain_counters[INDEX_RETAIN_BUSY_DROPS-INDEX_RETAIN_WINDOW_DROPS] +
        counters[CNT_REF_CAP_DROPS] + longint'(alerts) != longint'(dropped)) begin
      sb.error($sformatf(
               "%0d flood frames refused, counted %0d busy, %0d at the cap, %0d conflicts",
               dropped,
               retain_counters[INDEX_RETAIN_BUSY_DROPS-INDEX_RETAIN_WINDOW_DROPS],
               counters[CNT_REF_CAP_DROPS],
               alerts
               ));
    end
    if (retain_counters[INDEX_RETAIN_BUSY_DROPS-INDEX_RETAIN_WINDOW_DROPS] == 0) begin
      sb.error("no flood frame found the comparisons busy");
    end
    ref_finish();
  endtask

  initial run();
endmodule
