// =============================================================================
// tb_top_syn_park.sv: refused inserts parked through a SYN flood
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_syn_park;
  `HD_TOP_HARNESS(#(
      .MAX_CYCLES(4_000_000)
  ))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_refuse_test.svh"
  `include "dv/top/tests/hd_ret_test.svh"
  import hd_ref_table_pkg::*;

  // The HBM takes no request while the final ACKs of 96 handshakes arrive,
  // so their inserts back up and the later ones are refused. The block stops
  // taking frames a few refusals after its insert queue fills, so every
  // connection holds a segment when its ACK's write-back runs, and every
  // refused one is a holding connection.
  localparam int CONNS = 96;
  localparam int HOLDERS = CONNS;
  localparam int FLOOD_PER_SET = 8;
  localparam int FIRST_SET = 3000;

  // The port stays closed for a fixed time, about twice what the frames
  // of the closed phase take at line rate, and not until ingress is idle,
  // because the block may stall ingress while every write waits
  localparam int CLOSED_CYCLES = 4000;

  // Retransmissions of a second-pass segment that did not leave
  localparam int RESEND_ROUNDS = 3;

  hd_ref_set_aim aim;
  hd_ref_conn    conns  [CONNS];
  bytes_t        streams[CONNS];

  function automatic bytes_t flood_syn(int set);
    hd_ref_pkt pkt = new();
    int port = -1;
    bit [31:0] src;
    bit [31:0] dst;
    while (port < 0) begin
      src  = 32'h0C00_0000 + 32'($urandom_range(0, 32'h9EFF_FFFF));
      dst  = {16'hAC10, 16'($urandom)};
      port = aim.port(src, dst, 16'd443, 8'd6, set);
    end
    pkt.src   = 128'(src);
    pkt.dst   = 128'(dst);
    pkt.sport = 16'(port);
    pkt.dport = 16'd443;
    pkt.proto = 8'd6;
    pkt.flags = 8'h02;
    pkt.seq   = $urandom;
    return pkt.build();
  endfunction

  function automatic hd_ref_conn connection(int number);
    hd_ref_pkt pkt = new();
    bit [31:0] src = 32'h0B80_0000 + 32'(number);
    bit [31:0] dst = 32'hAC14_0002;
    pkt.src   = 128'(src);
    pkt.dst   = 128'(dst);
    pkt.dport = 16'd443;
    pkt.sport = 16'(aim.port(src, dst, 16'd443, 8'd6, FIRST_SET + 5 * number));
    connection = new(pkt, 32'hFFFF_FE00 + 32'(97 * number), 32'h5000_0000 + 32'(number));
  endfunction

  function automatic bytes_t slice(bytes_t data, int first, int count);
    bytes_t part;
    for (int i = 0; i < count; i++) part.push_back(data[first+i]);
    return part;
  endfunction

  task automatic run();
    longint stalls;
    int refused_holders = 0;
    int resent = 0;
    bytes_t pending[int];

    h.reset_dut();
    ref_start(10);
    aim = new();

    // A release skips the bytes below the first held frame, so the model
    // needs the retained store to strip their later retransmission
    model.retain = retain_model(RETAIN_WINDOW_MAX, 1 << 20);
    model.traceless_open = 1'b1;
    model.seg.refusals_open = 1'b1;
    model.retain.busy_open = 1'b1;
    foreach (conns[c]) begin
      conns[c] = connection(c);
      streams[c] = ref_filler(300);
      foreach (automaton.patterns[0][i]) streams[c][150+i] = automaton.patterns[0][i];
      put(conns[c].syn());
      put(conns[c].syn_ack());
    end
    settle(1000);

    // Final ACKs with the write port closed, then the flood over their sets
    h.hbm_ready_pct = 0;
    h.rx_line_rate = 1'b1;
    foreach (conns[c]) begin
      put(conns[c].ack());
      if (c >= CONNS - HOLDERS) put(conns[c].data_at(0, slice(streams[c], 100, 50), 100));
    end
    for (int round = 0; round < FLOOD_PER_SET; round++) begin
      foreach (conns[c]) put(flood_syn(FIRST_SET + 5 * c));
    end
    for (int c = CONNS - HOLDERS; c < CONNS; c++) begin
      put(conns[c].data_at(0, slice(streams[c], 200, 100), 200));
    end
    h.wait_cycles(CLOSED_CYCLES);
    stalls = h.rx_stall_cycles;
    h.hbm_ready_pct = 100;
    wait_rx(200_000);
    h.rx_line_rate = 1'b0;
    h.wait_cycles(3000);

    // Every connection goes on: its stream in order, with the segments that
    // a parked context dropped sent again. The segment at offset 100 of
    // each connection compares retained bytes, and more than 16 comparisons
    // at once drop segments (RETAIN_BUSY_DROPS). It is therefore sent in a
    // second pass, 30 cycles apart, once the read-backs that the earlier
    // segments start have ended, because those end together microseconds
    // after their segments and would bring the comparisons together.
    foreach (conns[c]) begin
      h.wait_cycles(30);
      put(conns[c].data_at(0, slice(streams[c], 0, 100), 0));
      put(conns[c].data(1, {ref_filler(11), automaton.patterns[1]}));
      if (c >= CONNS - HOLDERS) begin
        put(conns[c].data_at(0, slice(streams[c], 200, 100), 200));
      end
    end
    settle(1000);
    foreach (conns[c]) begin
      bytes_t frame = (c >= CONNS - HOLDERS) ? conns[c].data_at(0, slice(streams[c], 100, 100), 100) :
          conns[c].data_at(0, slice(streams[c], 100, 200), 100);
      h.wait_cycles(30);
      pending[next_id] = frame;
      put(frame);
    end
    settle(1000);

    // The lanes still bring comparisons together at times, and one that
    // finds 16 in progress is dropped (RETAIN_BUSY_DROPS) while its flow's
    // later frames wait for its bytes in the segment store. Its sender
    // retransmits it, as TCP does, so a second-pass segment that did not
    // leave is sent again. A busy drop in the first pass needs no resend,
    // because its bytes lie wholly below the scan point.
    for (int round = 0; round <= RESEND_ROUNDS; round++) begin
      bit left[int];
      bytes_t again[$];
      foreach (h.tx_frames[i]) left[h.tx_frames[i].id] = 1'b1;
      foreach (pending[id]) if (!left.exists(id)) again.push_back(pending[id]);
      if (again.size() == 0) break;
      if (round == RESEND_ROUNDS) begin
        sb.error($sformatf("%0d second-pass segments still not sent after %0d resends",
                           again.size(), RESEND_ROUNDS));
        break;
      end
      pending.delete();
      foreach (again[i]) begin
        h.wait_cycles(30);
        pending[next_id] = again[i];
        put(again[i]);
      end
      resent += again.size();
      settle(1000);
    end

    drain_rings();
    refusal_run_model();
    ref_compare();
    check_retain_counters();

    foreach (sb.got_events[e]) begin
      if (sb.got_events[e].hdr.kind == EVENT_EVICTION && sb.got_events[e].hdr.reason == 8'd3) begin
        refused_holders++;
      end
    end
    // The closed port is only the means of filling the insert queue, so
    // stall cycles are reported and not judged here
    $display("%s: REFUSED_INSERTS %0d (%0d placed by the model), PARKED_DROPS %0d, PARK_REFUSED %0d, %0d holding connections refused, RETAIN_BUSY_DROPS %0d, %0d segments resent, stall cycles %0d with the port closed and %0d in all",
             h.test, counters[CNT_REFUSED_INSERTS], model.refusals, counters[INDEX_PARKED_DROPS],
             counters[INDEX_PARK_REFUSED], refused_holders,
             retain_counters[INDEX_RETAIN_BUSY_DROPS-INDEX_RETAIN_WINDOW_DROPS], resent, stalls,
             h.rx_stall_cycles);
    if (counters[CNT_REFUSED_INSERTS] == 0) sb.error("no insert refused, so nothing was parked");
    if (refused_holders == 0) sb.error("no holding connection was refused");
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
