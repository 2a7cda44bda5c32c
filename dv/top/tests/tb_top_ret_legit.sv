// =============================================================================
// tb_top_ret_legit.sv: legitimate TCP retransmissions and probes
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_ret_legit;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(3_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_ret_test.svh"

  localparam int MSS = 1000;

  bytes_t streams[hd_ref_conn];

  // ---------------------------------------------------------------------------
  // Connections
  // ---------------------------------------------------------------------------

  task automatic connection(output hd_ref_conn conn, input int number, input bit ipv6,
                            input bit [31:0] client_isn, input bit timestamps, input int bytes);
    hd_ref_pkt pkt = new();
    pkt.ipv6 = ipv6;
    if (ipv6) begin
      pkt.src = {96'h2001_0DB8_0000_0000_0000_0005, 32'(number)};
      pkt.dst = {96'h2001_0DB8_0000_0000_0000_0006, 32'(number)};
      pkt.tpid.push_back(16'h8100);
      pkt.vid.push_back(12'(100 + number));
      pkt.ext_type.push_back(8'd60);
      pkt.ext_words = 1;
    end else begin
      pkt.src = 128'(32'h0A60_0000 + number);
      pkt.dst = 128'(32'h0A61_0000 + number);
    end
    pkt.sport = 16'(41000 + number);
    pkt.dport = 16'd443;
    pkt.ts_valid = timestamps;
    pkt.ts_value = 32'(1000 * number);
    conn = new(pkt, client_isn, 32'h2000_0000 + 32'(number) * 32'h0100_0000);
    conn.server.ts_value = 32'(7000 + number);
    streams[conn] = ref_filler(bytes);
    put(conn.syn());
    put(conn.syn_ack());
    put(conn.ack());
  endtask

  // Client bytes [first, first + count) of the connection's stream
  function automatic bytes_t client_data(hd_ref_conn conn, int first, int count);
    bytes_t payload;
    for (int i = 0; i < count; i++) payload.push_back(streams[conn][first+i]);
    return conn.segment(0, 8'h18, payload, conn.client_isn + 1 + 32'(first), conn.server_isn + 1);
  endfunction

  function automatic bytes_t server_ack(hd_ref_conn conn, int offset, bit [15:0] window = 16'hFFFF);
    bytes_t frame;
    conn.server.window = window;
    frame = conn.segment(1, 8'h10, '{}, conn.server_isn + 1, conn.client_isn + 1 + 32'(offset));
    conn.server.window = 16'hFFFF;
    return frame;
  endfunction

  // A gap between segments keeps a long run under the cell's reference cap
  task automatic send_range(hd_ref_conn conn, int first, int count, int gap = 0);
    for (int at = first; at < first + count; at += MSS) begin
      put(client_data(conn, at, (first + count - at < MSS) ? first + count - at : MSS));
      if (gap > 0) h.wait_cycles(gap);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  // Duplicate acknowledgements of 2000, then the oldest unacknowledged
  // segment again
  task automatic fast_retransmit();
    hd_ref_conn conn;
    connection(conn, 1, 1'b0, 32'h1100_0000, 1'b1, 5 * MSS);
    send_range(conn, 0, 5 * MSS);
    repeat (3) put(server_ack(conn, 2 * MSS));
    put(client_data(conn, 2 * MSS, MSS));
    put(server_ack(conn, 5 * MSS));
  endtask

  // A window of 16 segments in flight, the first three acknowledged, and
  // the 12th segment resent as a selective retransmission would
  task automatic deep_hole();
    hd_ref_conn conn;
    connection(conn, 2, 1'b1, 32'h2200_0000, 1'b0, 16 * MSS);
    send_range(conn, 0, 16 * MSS, MSS / 2);
    put(server_ack(conn, 3 * MSS, 16'(16 * MSS)));
    put(server_ack(conn, 3 * MSS, 16'(16 * MSS)));
    put(client_data(conn, 11 * MSS, MSS));
    put(server_ack(conn, 16 * MSS));
  endtask

  // A resend of 500 to 1499 after 1000 was acknowledged
  task automatic spurious_straddle();
    hd_ref_conn conn;
    connection(conn, 3, 1'b0, 32'h3300_0000, 1'b1, 2 * MSS);
    send_range(conn, 0, 2 * MSS);
    put(server_ack(conn, MSS));
    put(client_data(conn, MSS / 2, MSS));
    put(server_ack(conn, 2 * MSS));
  endtask

  // The acknowledgement passed the block and was lost behind it, so the
  // timeout resend lies wholly below the acknowledgement point. A keep-alive
  // probe with one byte and one without follow.
  task automatic lost_ack(int number, bit ipv6);
    hd_ref_conn conn;
    bytes_t probe;
    connection(conn, number, ipv6, 32'h4400_0000 + 32'(number), 1'b1, 1200);
    send_range(conn, 0, 1200);
    put(server_ack(conn, 1200));
    put(client_data(conn, 0, MSS));
    put(client_data(conn, MSS, 200));
    probe.push_back(8'h00);
    put(conn.segment(0, 8'h10, probe, conn.client_isn + 1200, conn.server_isn + 1));
    put(conn.segment(0, 8'h10, '{}, conn.client_isn + 1200, conn.server_isn + 1));
  endtask

  // The receiver closes its window, the sender probes with the next byte
  // twice, and the window opens again
  task automatic zero_window();
    hd_ref_conn conn;
    connection(conn, 6, 1'b0, 32'h6600_0000, 1'b0, 2 * MSS);
    send_range(conn, 0, MSS);
    put(server_ack(conn, MSS, 16'd0));
    put(client_data(conn, MSS, 1));
    put(server_ack(conn, MSS, 16'd0));
    put(client_data(conn, MSS, 1));
    put(server_ack(conn, MSS));
    put(client_data(conn, MSS, MSS));
    put(server_ack(conn, 2 * MSS));
  endtask

  // Stream offset 2047 is sequence number 2^32 - 1
  task automatic across_wrap();
    hd_ref_conn conn;
    connection(conn, 7, 1'b0, 32'hFFFF_F800, 1'b1, 4 * MSS);
    send_range(conn, 0, 4 * MSS);
    put(server_ack(conn, 2 * MSS));
    put(client_data(conn, 2 * MSS, MSS));
    put(server_ack(conn, 3 * MSS));
    put(client_data(conn, 3 * MSS / 2, MSS));
    put(server_ack(conn, 4 * MSS));
  endtask

  task automatic run();
    h.reset_dut();
    retain_setup(RETAIN_WINDOW_MAX, 1 << 20, 0);
    ref_start(10);
    model.retain = retain_model(RETAIN_WINDOW_MAX, 1 << 20);

    fast_retransmit();
    deep_hole();
    spurious_straddle();
    lost_ack(4, 1'b0);
    lost_ack(5, 1'b1);
    zero_window();
    across_wrap();

    settle(3000);
    ret_check();
    check_stripped();
    sb.note($sformatf(
            "retained copy: %0d compared, %0d stripped, peak %0d pages",
            model.retain.compared,
            model.retain.counter(
                INDEX_STRIPPED
            ),
            model.retain.peak_pages
            ));
    if (model.retain.counter(INDEX_RETAIN_CONFLICTS) != 0) begin
      sb.error("the model found a conflict in legitimate traffic");
    end
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
