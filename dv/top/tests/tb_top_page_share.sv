// =============================================================================
// tb_top_page_share.sv: four fast 9,000 B flows beside benign traffic
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_page_share;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(3_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"

  localparam int FAST_FLOWS = 4;
  localparam int ROUNDS = 40;
  localparam int BENIGN_PER_ROUND = 6;
  localparam int JUMBO = 9000;

  task automatic run();
    hd_ref_pkt fast[FAST_FLOWS];
    bit fast_keys[string];
    hd_ref_traffic traffic;
    int fast_sent = 0;
    int fast_out = 0;
    int benign_sent = 0;
    bit [31:0] pages;
    longint drops;
    h.reset_dut();
    ref_start(12);

    for (int f = 0; f < FAST_FLOWS; f++) begin
      fast[f] = new();
      fast[f].src = 128'(32'h0A70_0001 + f);
      fast[f].dst = 128'(32'h0A71_0001);
      fast[f].sport = 16'(8000 + f);
      fast[f].dport = 16'd8100;
      fast[f].payload = ref_filler(JUMBO - 42);
      fast_keys[ref_parse(fast[f].build(), cfg).key_text] = 1;
    end
    traffic = new(automaton);
    traffic.size = SIZE_JUMBO;
    traffic.tcp_pct = 30;
    traffic.add_flows(200, 2);

    // Each round is ten frame slots at 100 Gb/s: one 9,000 B frame of each
    // fast flow (10 Gb/s each, about three times a lane) and six benign
    // frames of 9,000 B, each from one of 200 flows
    h.rx_line_rate = 1'b1;
    for (int round = 0; round < ROUNDS; round++) begin
      for (int slot = 0; slot < FAST_FLOWS + BENIGN_PER_ROUND; slot++) begin
        if (slot % 3 == 0 && slot / 3 < FAST_FLOWS) begin
          fast[slot/3].payload = ref_filler(JUMBO - 42);
          put(fast[slot/3].build());
          fast_sent++;
        end else begin
          bytes_t frame = traffic.next();
          if (frame.size() > 0) begin
            put(frame);
            benign_sent++;
          end
        end
      end
    end
    settle(2000, 1_500_000);
    h.rx_line_rate = 1'b0;
    h.csr_read(CSR_PAGES, pages);

    // The fast flows may lose frames above their page share; every benign
    // frame must leave as the model says
    ref_run_model();
    foreach (model.expects[i]) begin
      if (fast_keys.exists(model.expects[i].flow)) begin
        if (!model.expects[i].any_outcome) begin
          model.open_frames++;
          model.open_bytes += 64'(model.expects[i].data.size());
          model.counters[CNT_TX_FRAMES]--;
          model.counters[CNT_TX_BYTES] -= 64'(model.expects[i].data.size());
        end
        model.expects[i].any_outcome = 1'b1;
      end
    end
    foreach (fast_keys[k]) model.flows[k].unchecked = 1'b1;
    ref_compare();
    foreach (h.tx_frames[i]) begin
      if (fast_keys.exists(ref_parse(h.tx_frames[i].data, cfg).key_text)) fast_out++;
    end

    // Share and cap drops leave by the drop path, so DROP_FRAMES beyond the
    // model's benign drops must equal the fast flows' loss
    drops = longint'(counters[CNT_DROP_FRAMES] - model.counters[CNT_DROP_FRAMES]);
    if (h.rx_stall_cycles != 0) begin
      sb.error($sformatf("ingress stalled %0d cycles", h.rx_stall_cycles));
    end
    if (fast_out == fast_sent) sb.error("no fast-flow frame was dropped at its page share");
    if (drops != longint'(fast_sent - fast_out)) begin
      sb.error($sformatf("DROP_FRAMES %0d beyond the benign drops, fast flows lost %0d", drops,
                         fast_sent - fast_out));
    end
    if (longint'(counters[CNT_REF_CAP_DROPS] + counters[CNT_PAGE_LIMIT_DROPS]) != drops) begin
      sb.error($sformatf("REF_CAP_DROPS %0d + PAGE_LIMIT_DROPS %0d, fast flows lost %0d",
                         counters[CNT_REF_CAP_DROPS], counters[CNT_PAGE_LIMIT_DROPS], drops));
    end
    sb.note($sformatf({"fast flows: %0d sent, %0d left, %0d at the reference cap, %0d above ",
                       "the page share; benign frames %0d; peak pages %0d; stall cycles %0d"},
                      fast_sent, fast_out, counters[CNT_REF_CAP_DROPS],
                      counters[CNT_PAGE_LIMIT_DROPS], benign_sent, pages[31:16],
                      h.rx_stall_cycles));
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
