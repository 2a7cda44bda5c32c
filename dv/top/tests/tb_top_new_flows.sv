// =============================================================================
// tb_top_new_flows.sv: a new UDP flow in every 64 B frame
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_new_flows;
  `HD_TOP_HARNESS(#(
      .MAX_CYCLES(20_000_000)
  ))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_refuse_test.svh"
  `include "dv/top/tests/hd_hbm_monitor.svh"
  import hd_ref_table_pkg::*;

  localparam int TABLE_BUCKET_BITS = 16;
  localparam int FLOWS = 10_000;
  localparam int SECOND_LOOKS = 200;
  localparam int RETRY_GAP_CYCLES = 40;
  localparam real TARGET_GBPS = 100.0;
  localparam real CLOCK_NS = 2.353;

  hd_ref_pkt ends[FLOWS];

  // ---------------------------------------------------------------------------
  // Records found in HBM
  // ---------------------------------------------------------------------------

  // A flow has a record when one of its four candidate slots holds its key
  // with the valid bit
  task automatic has_record(hd_ref_flow flow, output bit found);
    int slots[4] = '{
        2 * flow.desc.bucket1,
        2 * flow.desc.bucket1 + 1,
        2 * flow.desc.bucket2,
        2 * flow.desc.bucket2 + 1
    };
    found = 1'b0;
    foreach (slots[s]) begin
      bit [511:0] key_line;
      bit same_key = 1'b1;
      h.hbm_read_line(40'(slot_addr(slots[s])), key_line);
      foreach (flow.desc.key[j]) begin
        if (key_line[8*(KEY_LAST_BYTE-j)+:8] != flow.desc.key[j]) same_key = 1'b0;
      end
      if (key_line[8*KEY_VALID] && same_key) found = 1'b1;
    end
  endtask

  // A flow left without a record was refused (no event) or found no place
  // (one table-full record with its flow ID and ERR_STATUS bit 3)
  task automatic check_missing(int missing[$]);
    int want[bit [31:0]];
    int table_full = 0;
    bit [31:0] err_status;
    foreach (missing[i]) want[model.flows[model.flow_order[missing[i]]].desc.flow_id]++;
    foreach (sb.got_events[e]) begin
      hd_event_t record = sb.got_events[e];
      if (record.hdr.kind != EVENT_TABLE_FULL) continue;
      table_full++;
      if (!want.exists(record.hdr.flow_id) || want[record.hdr.flow_id] == 0) begin
        sb.error($sformatf("table-full record for flow %08x, which has a record", record.hdr.flow_id));
      end else begin
        want[record.hdr.flow_id]--;
      end
    end
    if (longint'(missing.size()) != counters[CNT_REFUSED_INSERTS] + counters[CNT_TABLE_FULL] ||
        longint'(table_full) != counters[CNT_TABLE_FULL]) begin
      sb.error($sformatf(
               "%0d flows without a record, REFUSED_INSERTS %0d, TABLE_FULL %0d, %0d table-full records",
               missing.size(), counters[CNT_REFUSED_INSERTS], counters[CNT_TABLE_FULL], table_full));
    end
    h.csr_read(CSR_ERR_STATUS, err_status);
    if (err_status[3] != (counters[CNT_TABLE_FULL] != 0)) begin
      sb.error($sformatf("ERR_STATUS %08x with TABLE_FULL %0d", err_status, counters[CNT_TABLE_FULL]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  task automatic run();
    longint stalls;
    longint in_wire_bytes = 0;
    real in_ns;
    real in_gbps;
    real resolution;
    int missing[$];
    int first_frames;

    h.reset_dut();
    ref_start(TABLE_BUCKET_BITS);

    // Every frame opens a flow of its own
    for (int n = 0; n < FLOWS; n++) begin
      ends[n] = new();
      ends[n].src = 128'(32'h0A00_0000 + 32'(n));
      ends[n].dst = 128'({16'hAC10, 16'($urandom)});
      ends[n].sport = 16'(1024 + n % 60000);
      ends[n].dport = 16'd4791;
    end
    hbm_phase_start();
    h.rx_line_rate = 1'b1;
    foreach (ends[n]) begin
      hd_ref_pkt pkt = ends[n].clone();
      pkt.payload = ref_filler(18);
      put(pkt.build());
    end
    wait_rx(400_000);
    settle(3000);
    h.rx_line_rate = 1'b0;
    hbm_phase_stop();
    stalls = h.rx_stall_cycles;
    first_frames = h.rx_frames.size();
    foreach (h.rx_frames[i]) in_wire_bytes += longint'(h.rx_frames[i].data.size()) + 24;
    in_ns = real'(h.rx_frames[$].ts - h.rx_frames[0].ts) + 84.0 * 8.0 / TARGET_GBPS;
    in_gbps = 8.0 * real'(in_wire_bytes) / in_ns;
    resolution = TARGET_GBPS * 2.0 * CLOCK_NS / in_ns;

    // Flows left without a record by the line-rate pass; the model of
    // this pass only names the flows
    foreach (h.rx_frames[i]) void'(model.process(h.rx_frames[i]));
    foreach (model.flow_order[i]) begin
      bit found;
      has_record(model.flows[model.flow_order[i]], found);
      if (!found) missing.push_back(i);
    end
    drain_rings();
    read_counters();
    $display("%s: %0d new flows at %0.2f Gb/s, stall cycles %0d, peak outstanding context reads %0d",
             h.test, first_frames, in_gbps, stalls, hbm_context_peak);
    $display("%s: inserts %0d, without a record %0d (REFUSED_INSERTS %0d, TABLE_FULL %0d), HBM write beats %0d",
             h.test, counters[CNT_INSERTS], missing.size(), counters[CNT_REFUSED_INSERTS],
             counters[CNT_TABLE_FULL], hbm_write_beats);
    begin
      real timer_share = (hbm_burst_beats == 0) ? 0.0 :
          100.0 * real'(hbm_timer_beats) / real'(hbm_burst_beats);
      // The beats of the whole phase, its settling included, over the
      // arrival span
      $display("%s: HBM write beats %0.1fM/s of arrival time, %0.2f per frame, timer region %0d beats (%0.1f%% of writes, %0.3f per frame)",
               h.test, 1.0e3 * real'(hbm_write_beats) / in_ns,
               real'(hbm_write_beats) / real'(first_frames), hbm_timer_beats, timer_share,
               real'(hbm_timer_beats) / real'(first_frames));
      if (hbm_burst_beats != hbm_write_beats) begin
        sb.error($sformatf("%0d write beats by burst length, %0d on the data channel",
                           hbm_burst_beats, hbm_write_beats));
      end
    end
    if (stalls != 0) sb.error($sformatf("ingress stalled %0d cycles", stalls));
    // No insert is refused at 64 B frames with a new flow in every frame
    // and the table at up to half load (Hiddenite-DPI Architecture,
    // section 5)
    if (counters[CNT_REFUSED_INSERTS] != 0) begin
      sb.error($sformatf("%0d inserts refused at line rate", counters[CNT_REFUSED_INSERTS]));
    end
    if (in_gbps < TARGET_GBPS - resolution) begin
      sb.error($sformatf("%0.2f Gb/s taken, below the %0.0f Gb/s target", in_gbps, TARGET_GBPS));
    end
    if (counters[CNT_INSERTS] != longint'(FLOWS - missing.size())) begin
      sb.error($sformatf("INSERTS %0d, but %0d flows have a record", counters[CNT_INSERTS],
                         FLOWS - missing.size()));
    end
    check_missing(missing);

    // A flow without a record is started again by its next frame after its
    // cell has left, and that frame's write-back inserts it. Accepted flows'
    // second frames find their records.
    foreach (missing[i]) begin
      hd_ref_pkt pkt = ends[missing[i]].clone();
      pkt.payload = ref_filler(18);
      put(pkt.build());
      h.wait_cycles(RETRY_GAP_CYCLES);
    end
    for (int k = 0; k < SECOND_LOOKS; k++) begin
      hd_ref_pkt pkt = ends[$urandom_range(0, FLOWS - 1)].reply();
      pkt.payload = ref_filler(18);
      put(pkt.build());
      h.wait_cycles(RETRY_GAP_CYCLES);
    end
    settle(3000);
    foreach (missing[i]) begin
      bit found;
      has_record(model.flows[model.flow_order[missing[i]]], found);
      if (!found) begin
        sb.error($sformatf("flow %08x without a record at line rate has none after its retry",
                           model.flows[model.flow_order[missing[i]]].desc.flow_id));
      end
    end

    // The whole run again in a model that takes the block's refusals
    model = model.spawn();
    drain_rings();
    refusal_run_model();
    ref_compare();
    if (h.rx_stall_cycles != stalls) begin
      sb.error($sformatf("ingress stalled %0d cycles in the retries", h.rx_stall_cycles - stalls));
    end
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
