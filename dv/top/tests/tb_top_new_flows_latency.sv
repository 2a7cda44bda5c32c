// =============================================================================
// tb_top_new_flows_latency.sv: new flows at line rate, four seeds
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_new_flows_latency;
  `HD_TOP_HARNESS(#(
      .MAX_CYCLES(2_000_000)
  ))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_refuse_test.svh"
  `include "dv/top/tests/hd_hbm_monitor.svh"
  import hd_ref_table_pkg::*;

  localparam int TABLE_BUCKET_BITS = 13;
  localparam int FLOWS = 4_000;
  localparam int PHASES = 4;
  localparam int unsigned SEEDS[PHASES] = '{32'd1_201, 32'd2_202, 32'd3_203, 32'd4_204};
  localparam int RETAIN_PAGES_LEAST = 256;
  localparam real TARGET_GBPS = 100.0;
  localparam real CLOCK_NS = 2.353;

  // Tuples of every phase, so that no flow is seen twice
  bit   used_pairs[string];

  // ---------------------------------------------------------------------------
  // Ingress stalls
  // ---------------------------------------------------------------------------

  // First stall cycle of the phase and the longest run of stall cycles
  longint stall_first = -1;
  longint stall_run = 0;
  longint stall_longest = 0;
  bit     stall_watch = 1'b0;

  /* verilator lint_off BLKSEQ */
  always @(posedge h.clk) begin
    if (stall_watch && h.rst_n && h.s_axis_rx_tvalid && !h.s_axis_rx_tready) begin
      if (stall_first < 0) stall_first = h.cycles;
      stall_run++;
      if (stall_run > stall_longest) stall_longest = stall_run;
    end else begin
      stall_run = 0;
    end
  end
  /* verilator lint_on BLKSEQ */

  // ---------------------------------------------------------------------------
  // Flows
  // ---------------------------------------------------------------------------

  // Random IPv4 addresses and ports; the endpoint pair, in either order,
  // must be new to the run and the endpoints must differ
  function automatic hd_ref_pkt new_flow();
    hd_ref_pkt pkt = new();
    forever begin
      string low;
      string high;
      pkt.src   = 128'($urandom);
      pkt.dst   = 128'($urandom);
      pkt.sport = 16'($urandom_range(65535, 1));
      pkt.dport = 16'($urandom_range(65535, 1));
      low  = $sformatf("%08x:%04x", pkt.src[31:0], pkt.sport);
      high = $sformatf("%08x:%04x", pkt.dst[31:0], pkt.dport);
      if (low == high) continue;
      if (low > high) begin
        string swap = low;
        low  = high;
        high = swap;
      end
      if (used_pairs.exists({low, "-", high})) continue;
      used_pairs[{low, "-", high}] = 1'b1;
      return pkt;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Records found in HBM
  // ---------------------------------------------------------------------------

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

  // A flow without a record was refused (no event) or found no place (one
  // table-full record with its flow ID)
  task automatic check_missing(int missing[$]);
    int want[bit [31:0]];
    int table_full = 0;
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
  endtask

  // ---------------------------------------------------------------------------
  // One seed
  // ---------------------------------------------------------------------------

  task automatic run_phase(int index, output string summary);
    longint stall_base;
    longint stalls;
    longint phase_start;
    longint in_wire_bytes = 0;
    real in_ns;
    real in_gbps;
    real resolution;
    int missing[$];
    int errors_before;
    hd_ref_pkt ends[$];

    // Each seed from reset, on rings of its own
    h.reset_dut();
    if (index > 0) begin
      h.rx_frames.delete();
      h.tx_frames.delete();
      sb.got_blocks.delete();
      sb.got_events.delete();
      phase++;
    end
    h.wait_cycles(4);
    h.csr_write(CSR_RETAIN_PAGES, RETAIN_PAGES_LEAST);
    ref_start(TABLE_BUCKET_BITS);
    errors_before = sb.errors;
    process::self().srandom(SEEDS[index]);
    for (int n = 0; n < FLOWS; n++) ends.push_back(new_flow());

    // Every frame of a flow of its own, at line rate
    stall_base = h.rx_stall_cycles;
    stall_first = -1;
    stall_longest = 0;
    stall_watch = 1'b1;
    phase_start = h.cycles;
    hbm_phase_start();
    h.rx_line_rate = 1'b1;
    foreach (ends[n]) begin
      hd_ref_pkt pkt = ends[n].clone();
      pkt.payload = ref_filler(18);
      put(pkt.build());
    end
    wait_rx(200_000);
    h.rx_line_rate = 1'b0;
    stall_watch = 1'b0;
    stalls = h.rx_stall_cycles - stall_base;
    settle(1000);
    hbm_phase_stop();

    foreach (h.rx_frames[i]) in_wire_bytes += longint'(h.rx_frames[i].data.size()) + 24;
    in_ns = real'(h.rx_frames[$].ts - h.rx_frames[0].ts) + 84.0 * 8.0 / TARGET_GBPS;
    in_gbps = 8.0 * real'(in_wire_bytes) / in_ns;
    resolution = TARGET_GBPS * 2.0 * CLOCK_NS / in_ns;

    // Flows left without a record; this run of the model only names them
    foreach (h.rx_frames[i]) void'(model.process(h.rx_frames[i]));
    foreach (model.flow_order[i]) begin
      bit found;
      has_record(model.flows[model.flow_order[i]], found);
      if (!found) missing.push_back(i);
    end
    drain_rings();
    read_counters();
    check_missing(missing);

    summary = $sformatf(
        "seed %0d: %0d frames at %0.2f Gb/s, %0d stall cycles of %0d offered%s, longest stall %0d, REFUSED_INSERTS %0d, TABLE_FULL %0d, peak context reads %0d",
        SEEDS[index], h.rx_frames.size(), in_gbps, stalls, longint'(h.rx_frames.size()) + stalls,
        (stall_first < 0) ? "" : $sformatf(" from cycle %0d (%0d into the phase)", stall_first,
                                           stall_first - phase_start),
        stall_longest, counters[CNT_REFUSED_INSERTS], counters[CNT_TABLE_FULL], hbm_context_peak);
    $display("%s: %s", h.test, summary);

    if (h.rx_frames.size() != FLOWS) begin
      sb.error($sformatf("seed %0d: %0d of %0d frames accepted", SEEDS[index], h.rx_frames.size(),
                         FLOWS));
    end
    if (stalls != 0) sb.error($sformatf("seed %0d: ingress stalled %0d cycles", SEEDS[index], stalls));
    if (in_gbps < TARGET_GBPS - resolution) begin
      sb.error($sformatf("seed %0d: %0.2f Gb/s taken, below the %0.0f Gb/s target", SEEDS[index],
                         in_gbps, TARGET_GBPS));
    end
    if (counters[CNT_INSERTS] != longint'(FLOWS - missing.size())) begin
      sb.error($sformatf("seed %0d: INSERTS %0d, but %0d flows have a record", SEEDS[index],
                         counters[CNT_INSERTS], FLOWS - missing.size()));
    end

    // Every frame against a model that takes the block's refusals
    model = model.spawn();
    refusal_run_model();
    ref_compare();
    summary = $sformatf("%s, %0d errors", summary, sb.errors - errors_before);
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  task automatic run();
    string summaries[PHASES];
    for (int index = 0; index < PHASES; index++) run_phase(index, summaries[index]);
    foreach (summaries[i]) $display("%s: %s", h.test, summaries[i]);
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
