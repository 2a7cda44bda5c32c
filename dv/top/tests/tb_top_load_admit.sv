// =============================================================================
// tb_top_load_admit.sv: automaton load with traffic and PAUSE clear
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_load_admit;
  `HD_TOP_HARNESS(#(
      .MAX_CYCLES(1_000_000)
  ))

  `include "dv/top/tests/hd_ref_test.svh"

  localparam int CONNS = 12;
  localparam int LATER_CONNS = 6;
  localparam int BEFORE_SEGMENTS = 4;
  localparam int DURING_SEGMENTS = 10;
  localparam int AFTER_SEGMENTS = 5;

  // Rounds are spaced so that no cell nears its reference cap. Frames sent
  // during the load may wait for it together, so a connection sends fewer
  // than the cap then
  localparam int ROUND_CYCLES = 80;

  // Both images hold "attack" as pattern 1 and "zz" as pattern 2, behind a
  // first pattern of other bytes, so their states and classes are numbered
  // differently
  function automatic hd_ref_automaton image_of(string lead);
    hd_ref_automaton image = new();
    image.add(str_bytes(lead), 0);
    image.add(str_bytes("attack"), 0);
    image.add(str_bytes("zz"), 0);
    image.build();
    return image;
  endfunction

  hd_ref_conn conns   [CONNS + LATER_CONNS];
  bytes_t     streams [CONNS + LATER_CONNS];
  bit  [31:0] flow_ids[CONNS + LATER_CONNS];
  int         offered = 0;

  function automatic hd_ref_conn connection(int number);
    hd_ref_pkt pkt = new();
    pkt.src = 128'(32'h0A7C_0000 + number);
    pkt.dst = 128'(32'h0A7D_0001);
    pkt.sport = 16'(42000 + number);
    pkt.dport = 16'd443;
    connection = new(pkt, 32'h6100_0000 + 32'(number) * 32'h0100_0000, 32'h7100_0000 + 32'(number));
  endfunction

  // One to three whole pieces, so no occurrence spans two segments
  task automatic send_segment(int c);
    string pieces[3] = '{" xx attack ", " and attack", " tt zz "};
    bytes_t payload;
    repeat ($urandom_range(1, 3)) payload = {payload, str_bytes(pieces[$urandom_range(0, 2)])};
    streams[c] = {streams[c], payload};
    put(conns[c].data(0, payload));
    offered++;
  endtask

  task automatic open_connection(int c);
    conns[c] = connection(c);
    flow_ids[c] = ref_parse(conns[c].syn(), cfg).flow_id;
    put(conns[c].syn());
    put(conns[c].syn_ack());
    put(conns[c].ack());
  endtask

  task automatic run();
    hd_ref_automaton first_image = image_of("mmmm");
    hd_ref_automaton second_image = image_of("qqtq");
    bit [31:0] status;
    bit [31:0] loads_before;
    int during = 0;
    int first_offered;
    int missed = 0;
    int wrong = 0;
    int sent[int];

    automaton = first_image;
    h.reset_dut();
    ref_start(10);
    foreach (conns[c]) if (c < CONNS) open_connection(c);
    for (int s = 0; s < BEFORE_SEGMENTS; s++) begin
      for (int c = 0; c < CONNS; c++) send_segment(c);
      h.wait_cycles(ROUND_CYCLES);
    end
    settle(1000);
    wait_status(STATUS_DRAINED, 1'b1, 10_000, "drained before the load");
    h.csr_read(CSR_STATUS, status);
    loads_before = 32'(status[STATUS_LOAD_NUMBER+:8]);

    // LOAD_START with PAUSE clear, and the connections go on sending
    h.host_write(load_addr() + 64'h0010_0000, second_image.image());
    csr_write64(CSR_LOAD_ADDR_LO, load_addr() + 64'h0010_0000);
    h.csr_write(CSR_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_LOAD_START)));
    first_offered = offered;
    fork
      for (int s = 0; s < DURING_SEGMENTS; s++) begin
        for (int c = 0; c < CONNS; c++) send_segment(c);
        h.wait_cycles(ROUND_CYCLES);
      end
      begin
        h.wait_cycles(10);
        wait_status(STATUS_LOAD_BUSY, 1'b0, 200_000, "load with traffic");
        during = offered - first_offered;
      end
    join
    h.csr_read(CSR_STATUS, status);
    if (!status[STATUS_LOAD_DONE] || status[STATUS_LOAD_REFUSED] ||
        32'(status[STATUS_LOAD_NUMBER+:8]) != ((loads_before + 1) & 32'hFF)) begin
      sb.error($sformatf("STATUS %08x after the load, load number %0d before", status,
                         loads_before));
    end
    sb.note($sformatf("%0d segments offered while LOAD_BUSY was read set", during));
    if (during == 0) sb.error("no segment offered during the load");

    // After the load, and six new connections
    for (int c = CONNS; c < CONNS + LATER_CONNS; c++) open_connection(c);
    for (int s = 0; s < AFTER_SEGMENTS; s++) begin
      for (int c = 0; c < CONNS + LATER_CONNS; c++) send_segment(c);
      h.wait_cycles(ROUND_CYCLES);
    end
    settle(1000);
    drain_rings();

    // Every occurrence reported once, and no other hit
    foreach (streams[c]) begin
      int expected[string];
      int got[string];
      int state = 0;
      int hits[$];
      foreach (streams[c][i]) begin
        state = first_image.step(state, streams[c][i], hits);
        foreach (hits[k]) expected[$sformatf("%0d@%0d", hits[k], i)]++;
      end
      foreach (sb.got_blocks[b]) begin
        hd_ref_block block = sb.got_blocks[b];
        if (block.flow_id != flow_ids[c]) continue;
        for (int i = 0; i < block.pattern.size(); i++) begin
          got[$sformatf("%0d@%0d", block.pattern[i], block.base + 64'(block.offset[i]))]++;
        end
      end
      foreach (expected[k]) begin
        if (!got.exists(k) || got[k] != expected[k]) begin
          if (missed < 10) begin
            sb.error($sformatf("connection %0d (%08x): occurrence %s reported %0d times", c,
                               flow_ids[c], k, got.exists(k) ? got[k] : 0));
          end
          missed++;
        end
      end
      foreach (got[k]) begin
        if (!expected.exists(k)) begin
          if (wrong < 10) begin
            sb.error($sformatf("connection %0d (%08x): hit %s is no occurrence", c, flow_ids[c], k));
          end
          wrong++;
        end
      end
    end
    sb.note($sformatf("%0d occurrences not reported once, %0d hits of no occurrence", missed, wrong));
    if (missed + wrong > 20) sb.error($sformatf("%0d more differences", missed + wrong - 20));

    read_counters();
    if (counters[CNT_REF_CAP_DROPS] != 0) begin
      sb.error($sformatf("REF_CAP_DROPS %0d: the stimulus came too fast", counters[CNT_REF_CAP_DROPS]));
    end

    // Every frame leaves once
    foreach (h.tx_frames[i]) begin
      if (sent.exists(h.tx_frames[i].id)) sb.error($sformatf("frame %0d left twice", h.tx_frames[i].id));
      sent[h.tx_frames[i].id] = 1;
    end
    foreach (h.rx_frames[i]) begin
      if (!sent.exists(h.rx_frames[i].id)) sb.error($sformatf("frame %0d never left", h.rx_frames[i].id));
    end
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
