// =============================================================================
// tb_top_synack_repeat.sv: repeated SYN-ACKs and responder data in SYN_RCVD
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_synack_repeat;
  `HD_TOP_HARNESS(#(
      .MAX_CYCLES(1_000_000)
  ))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_ret_test.svh"

  localparam string GREETING = "hello attack zz";

  function automatic hd_ref_conn connection(int number);
    hd_ref_pkt pkt = new();
    pkt.src = 128'(32'h0A78_0000 + number);
    pkt.dst = 128'(32'h0A79_0001);
    pkt.sport = 16'(40000 + number);
    pkt.dport = 16'd80;
    connection = new(pkt, 32'h5100_0000 + 32'(number) * 32'h0100_0000, 32'hFFFF_FFF0 + 32'(number));
  endfunction

  task automatic run();
    hd_ref_conn repeat_conn = connection(0);
    hd_ref_conn resend_conn = connection(1);
    hd_ref_conn half_conn = connection(2);
    bytes_t greeting = str_bytes(GREETING);
    bit [31:0] repeat_id;
    int expected[string];
    int got[string];
    int resend_id;
    int state = 0;
    int hits[$];

    h.reset_dut();
    retain_setup(RETAIN_WINDOW_MAX, 1 << 20, 0);
    ref_start(10);
    model.retain = retain_model(RETAIN_WINDOW_MAX, 1 << 20);
    repeat_id = ref_parse(repeat_conn.syn(), cfg).flow_id;

    // The responder's bytes without ACK, the same SYN-ACK again, the same
    // bytes again, then the handshake ACK and data both ways
    put(repeat_conn.syn());
    put(repeat_conn.syn_ack());
    put(repeat_conn.segment(1, 8'h08, greeting, repeat_conn.server_isn + 1, 0));
    put(repeat_conn.syn_ack());
    put(repeat_conn.segment(1, 8'h08, greeting, repeat_conn.server_isn + 1, 0));
    put(repeat_conn.ack());
    repeat_conn.server_seq = repeat_conn.server_isn + 1 + 32'(greeting.size());
    put(repeat_conn.data(0, {ref_filler(20), automaton.patterns[1], ref_filler(9)}));
    put(repeat_conn.data(1, {ref_filler(33), automaton.patterns[0], ref_filler(4)}));

    // The responder's bytes with the acknowledgement of the handshake, the
    // initiator's ACK, and the same bytes again before the initiator
    // acknowledges them
    put(resend_conn.syn());
    put(resend_conn.syn_ack());
    put(resend_conn.data(1, greeting));
    put(resend_conn.segment(0, 8'h10, '{}, resend_conn.client_isn + 1,
                            resend_conn.server_isn + 1));
    resend_id = next_id;
    put(resend_conn.segment(1, 8'h18, greeting, resend_conn.server_isn + 1,
                            resend_conn.client_isn + 1));

    // The same bytes, and no handshake ACK
    put(half_conn.syn());
    put(half_conn.syn_ack());
    put(half_conn.data(1, greeting));
    settle(1000);

    ret_check();

    // The greeting's hits once on the responder's side of the first flow
    foreach (greeting[i]) begin
      state = automaton.step(state, greeting[i], hits);
      foreach (hits[k]) expected[$sformatf("%0d@%0d", hits[k], i)]++;
    end
    foreach (sb.got_blocks[b]) begin
      hd_ref_block block = sb.got_blocks[b];
      if (block.flow_id != repeat_id || block.dir != 1) continue;
      for (int i = 0; i < block.pattern.size(); i++) begin
        if (block.base + 64'(block.offset[i]) < 64'(greeting.size())) begin
          got[$sformatf("%0d@%0d", block.pattern[i], block.base + 64'(block.offset[i]))]++;
        end
      end
    end
    if (expected.size() == 0) sb.error("the greeting holds no pattern");
    foreach (expected[k]) begin
      if (!got.exists(k) || got[k] != 1) begin
        sb.error($sformatf("repeated SYN-ACK: hit %s of the greeting reported %0d times", k,
                           got.exists(k) ? got[k] : 0));
      end
    end

    // The resend leaves with its payload removed
    foreach (h.tx_frames[i]) begin
      if (h.tx_frames[i].id == resend_id && h.tx_frames[i].data.size() > 60) begin
        sb.error($sformatf("resent responder bytes left whole (%0d bytes, 60 with them removed)",
                           h.tx_frames[i].data.size()));
      end
    end
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
