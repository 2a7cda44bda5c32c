// =============================================================================
// tb_top_ret_window.sv: retained span filled to RETAIN_WINDOW
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_ret_window;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(3_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_ret_test.svh"

  // A window of 255 pages needs about 1 MB through one lane, over a million
  // cycles, so the rule is shown at four pages
  localparam int WINDOW = 4;
  localparam int PAGE = 4096;
  localparam int MSS = 1024;
  localparam int GAP = 700;

  // Offset 0 is sequence number 2^32 - 3 x 4,096, so the four pages of the
  // window run across the wrap
  localparam bit [31:0] CLIENT_ISN = 32'hFFFF_CFFF;

  hd_ref_conn conn;
  bytes_t     stream;

  function automatic bytes_t client_data(int first, int count, bit change = 1'b0);
    bytes_t payload;
    for (int i = 0; i < count; i++) payload.push_back(stream[first+i]);
    if (change) foreach (automaton.patterns[4][i]) payload[i] = automaton.patterns[4][i];
    return conn.segment(0, 8'h18, payload, CLIENT_ISN + 1 + 32'(first), conn.server_isn + 1);
  endfunction

  function automatic bytes_t server_ack(int offset);
    return conn.segment(1, 8'h10, '{}, conn.server_isn + 1, CLIENT_ISN + 1 + 32'(offset));
  endfunction

  // Each segment waits for most of the lane's scan of the one before, so
  // the cell stays under its reference cap
  task automatic send(bytes_t frame);
    put(frame);
    h.wait_cycles(GAP);
  endtask

  task automatic run();
    hd_ref_pkt pkt = new();
    h.reset_dut();
    retain_setup(WINDOW, 1 << 20, 0);
    ref_start(10);
    model.retain = retain_model(WINDOW, 1 << 20);

    pkt.src = 128'(32'h0A80_0001);
    pkt.dst = 128'(32'h0A81_0001);
    pkt.sport = 16'd46000;
    pkt.dport = 16'd873;
    conn = new(pkt, CLIENT_ISN, 32'h0123_4567);
    stream = ref_filler(8 * PAGE);
    put(conn.syn());
    put(conn.syn_ack());
    put(conn.ack());

    // The acknowledgement point 100 bytes into the first page, then the
    // span filled to the last byte of its fourth page
    send(client_data(0, MSS));
    send(server_ack(100));
    for (int at = MSS; at < WINDOW * PAGE; at += MSS) send(client_data(at, MSS));

    // One more byte, and a segment across the page end, touch a fifth page
    send(client_data(WINDOW * PAGE, 1));
    send(client_data(WINDOW * PAGE - MSS / 2, MSS));

    // Resends at the acknowledgement point must find the first page's copy
    send(client_data(100, MSS));
    send(client_data(100, MSS, 1'b1));
    send(client_data(0, 2 * MSS));

    // Once the first page is acknowledged past its end, the refused segment
    // fits, and the next page is again one too many
    send(server_ack(PAGE + 100));
    send(client_data(WINDOW * PAGE, MSS));
    send(client_data(WINDOW * PAGE + MSS, PAGE - MSS));
    send(client_data((WINDOW + 1) * PAGE, MSS));
    send(client_data(PAGE + 100, MSS));
    send(client_data(PAGE + 100, MSS, 1'b1));
    send(server_ack((WINDOW + 1) * PAGE));

    settle(3000);
    ret_check();
    sb.note($sformatf(
            "retained copy: %0d window drops, %0d compared, %0d conflicts, peak %0d pages",
            model.retain.counter(
                INDEX_RETAIN_WINDOW_DROPS
            ),
            model.retain.compared,
            model.retain.counter(
                INDEX_RETAIN_CONFLICTS
            ),
            model.retain.peak_pages
            ));
    if (model.retain.counter(INDEX_RETAIN_WINDOW_DROPS) != 3) begin
      sb.error($sformatf(
               "the model dropped %0d segments at the window, the test expects 3",
               model.retain.counter(
                   INDEX_RETAIN_WINDOW_DROPS
               )
               ));
    end
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
