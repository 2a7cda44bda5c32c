// =============================================================================
// tb_top_ret_forged.sv: forged acknowledgements and changed retransmissions
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_ret_forged;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(2_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_ret_test.svh"

  localparam int MSS = 1000;

  hd_ref_conn conn;
  bytes_t     stream;
  bit         client_dir;

  function automatic bytes_t client_data(int first, bytes_t payload);
    return conn.segment(0, 8'h18, payload, conn.client_isn + 1 + 32'(first), conn.server_isn + 1);
  endfunction

  function automatic bytes_t slice(int first, int count);
    bytes_t part;
    for (int i = 0; i < count; i++) part.push_back(stream[first+i]);
    return part;
  endfunction

  // A copy of stream bytes [first, first + count) with a drop pattern at
  // offset at of the copy
  function automatic bytes_t changed(int first, int count, int at);
    bytes_t part = slice(first, count);
    foreach (automaton.patterns[4][i]) part[at+i] = automaton.patterns[4][i];
    return part;
  endfunction

  // The acknowledgement is sent by the attacker under the server's address
  function automatic bytes_t forged_ack(int offset);
    return conn.segment(1, 8'h10, '{}, conn.server_isn + 1, conn.client_isn + 1 + 32'(offset));
  endfunction

  // Every payload byte that leaves must equal the first copy of its offset
  // that left, which is the copy the lane scanned
  function automatic void check_no_unscanned();
    bit [7:0] first_copy[int];
    int changed_bytes = 0;
    foreach (h.tx_frames[i]) begin
      hd_ref_desc out = ref_parse(h.tx_frames[i].data, cfg);
      int offset = int'(out.seq - conn.client_isn - 1);
      if (out.err != ERR_NONE || !out.is_tcp || out.dir != client_dir) continue;
      if (out.flags[TCP_SYN] || out.payload_len == 0) continue;
      foreach (out.payload[b]) begin
        if (!first_copy.exists(offset + b)) first_copy[offset+b] = out.payload[b];
        else if (first_copy[offset+b] != out.payload[b]) changed_bytes++;
      end
    end
    if (changed_bytes != 0) begin
      sb.error($sformatf("%0d payload bytes left that differ from the scanned copy", changed_bytes
               ));
    end
  endfunction

  task automatic run();
    hd_ref_pkt pkt = new();
    h.reset_dut();
    retain_setup(RETAIN_WINDOW_MAX, 1 << 20, 0);
    ref_start(10);
    model.retain = retain_model(RETAIN_WINDOW_MAX, 1 << 20);

    pkt.src = 128'(32'h0A70_0001);
    pkt.dst = 128'(32'h0A71_0001);
    pkt.sport = 16'd45000;
    pkt.dport = 16'd25;
    pkt.ts_valid = 1'b1;
    pkt.ts_value = 32'd100;
    conn = new(pkt, 32'h5000_0000, 32'h6000_0000);
    stream = ref_filler(4 * MSS);
    begin
      bytes_t syn = conn.syn();
      client_dir = ref_parse(syn, cfg).dir;
      put(syn);
    end
    put(conn.syn_ack());
    put(conn.ack());
    put(client_data(0, slice(0, MSS)));
    put(client_data(MSS, slice(MSS, MSS)));

    // An acknowledgement of everything forwarded releases the copy, so the
    // changed resend below it can leave only without its payload
    put(forged_ack(2 * MSS));
    put(client_data(MSS, changed(MSS, MSS, 300)));

    // An acknowledgement of bytes never forwarded is refused and moves
    // nothing, so the copy of 2000 on is still compared
    put(client_data(2 * MSS, slice(2 * MSS, MSS)));
    put(forged_ack(5 * MSS));
    put(client_data(2 * MSS, changed(2 * MSS, MSS / 2, 100)));

    // A changed resend across the acknowledgement point, its changed bytes
    // below it and equal bytes above
    put(client_data(3 * MSS / 2, changed(3 * MSS / 2, MSS, 200)));

    // The rest of the stream goes on after the attack
    put(client_data(3 * MSS, slice(3 * MSS, MSS)));
    put(conn.segment(1, 8'h10, '{}, conn.server_isn + 1, conn.client_isn + 1 + 32'(4 * MSS)));

    settle(3000);
    ret_check();
    check_stripped();
    check_no_unscanned();
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
