// =============================================================================
// tb_top_ctx_error.sv: context read error on an established connection
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_ctx_error;
  `HD_TOP_HARNESS(#(
      .MAX_CYCLES(1_000_000)
  ))

  `include "dv/top/tests/hd_ref_test.svh"

  localparam int CONNS = 3;
  localparam int VICTIM = 1;

  hd_ref_conn conns[CONNS];
  bytes_t     streams[CONNS];

  function automatic hd_ref_conn connection(int number);
    hd_ref_pkt pkt = new();
    pkt.src = 128'(32'h0A76_0000 + number);
    pkt.dst = 128'(32'h0A77_0001);
    pkt.sport = 16'(39000 + number);
    pkt.dport = 16'd443;
    connection = new(pkt, 32'h4000_0000 + 32'(number) * 32'h0100_0000, 32'hFFFF_FF00 + 32'(number));
  endfunction

  function automatic bytes_t slice(bytes_t data, int first, int count);
    bytes_t part;
    for (int i = 0; i < count; i++) part.push_back(data[first+i]);
    return part;
  endfunction

  // Slot of the record holding the key of frame, or -1
  task automatic find_slot(bytes_t frame, output int slot);
    hd_ref_desc desc = ref_parse(frame, cfg);
    int slots[4] = '{
        2 * desc.bucket1, 2 * desc.bucket1 + 1, 2 * desc.bucket2, 2 * desc.bucket2 + 1
    };
    slot = -1;
    foreach (slots[s]) begin
      bit [511:0] line;
      bit same = 1'b1;
      h.hbm_read_line(40'(slot_addr(slots[s])), line);
      foreach (desc.key[j]) if (line[8*(KEY_LAST_BYTE-j)+:8] != desc.key[j]) same = 1'b0;
      if (line[8*KEY_VALID] && same) slot = slots[s];
    end
  endtask

  task automatic run();
    int slot;
    int failed_id;
    int victim_frames = 0;
    int victim_sent = 0;
    int read_errors = 0;
    int sent[int];
    bit [31:0] err_status;

    h.reset_dut();
    ref_start(10);

    // Connections with 300 and 100 bytes sent, a pattern in each direction,
    // then written back
    foreach (conns[c]) begin
      conns[c] = connection(c);
      streams[c] = ref_filler(900);
      foreach (automaton.patterns[0][i]) begin
        streams[c][350+i] = automaton.patterns[0][i];
        streams[c][550+i] = automaton.patterns[0][i];
        streams[c][750+i] = automaton.patterns[0][i];
      end
      put(conns[c].syn());
      put(conns[c].syn_ack());
      put(conns[c].ack());
      put(conns[c].data_at(0, slice(streams[c], 0, 300), 0));
      put(conns[c].data(1, {ref_filler(40), automaton.patterns[1], ref_filler(56)}));
    end
    foreach (conns[c]) conns[c].client_seq = conns[c].client_isn + 301;
    settle(1000);

    // The victim's next context read answers SLVERR once
    find_slot(conns[VICTIM].segment(0, 8'h10, '{}, conns[VICTIM].client_seq, 0), slot);
    if (slot < 0) sb.error("the victim connection has no record");
    else h.hbm_inject_error(40'(slot_addr(slot)), 1'b0, 1);

    // X, then Y, Z and the other side's reply acknowledging all of them
    failed_id = next_id + 2 * VICTIM;
    foreach (conns[c]) begin
      put(conns[c].data_at(0, slice(streams[c], 300, 200), 300));
      put(conns[c].data_at(0, slice(streams[c], 500, 200), 500));
    end
    settle(1000);
    foreach (conns[c]) begin
      put(conns[c].data_at(0, slice(streams[c], 700, 200), 700));
      conns[c].client_seq = conns[c].client_isn + 901;
      put(conns[c].data(1, ref_filler(50)));
    end
    settle(1000);

    foreach (h.rx_frames[i]) begin
      if (h.rx_frames[i].id == failed_id) begin
        void'(model.process_untracked(h.rx_frames[i], 1'b1));
      end else begin
        void'(model.process(h.rx_frames[i]));
      end
    end
    drain_rings();
    sb.check_egress(model, h.tx_frames);
    sb.check_hits(model);
    sb.check_events(model, 1'b1);
    read_counters();
    sb.check_counters(model, counters);
    if (sb.errors != 0) show_counters();
    check_table();

    // Nothing of the victim held or dropped
    foreach (h.tx_frames[i]) sent[h.tx_frames[i].id] = 1;
    foreach (h.rx_frames[i]) begin
      hd_ref_desc desc = ref_parse(h.rx_frames[i].data, cfg);
      if (desc.flow_id != ref_parse(conns[VICTIM].syn(), cfg).flow_id) continue;
      victim_frames++;
      if (sent.exists(h.rx_frames[i].id)) victim_sent++;
    end
    if (victim_sent != victim_frames) begin
      sb.error($sformatf("%0d of the victim's %0d frames left", victim_sent, victim_frames));
    end
    foreach (sb.got_events[e]) begin
      if (sb.got_events[e].hdr.kind == EVENT_ERROR && sb.got_events[e].hdr.reason == MEMERR_HBM_READ)
        read_errors++;
    end
    if (read_errors != 1) sb.error($sformatf("%0d read-error records, expected 1", read_errors));
    h.csr_read(CSR_ERR_STATUS, err_status);
    if (!err_status[ERRST_HBM_READ]) sb.error($sformatf("ERR_STATUS %08x", err_status));
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
