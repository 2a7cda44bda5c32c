// =============================================================================
// tb_top_ret_slide.sv: read-back frame sliding the acknowledgement point
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_ret_slide;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(3_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_ret_test.svh"

  localparam int WINDOW = 4;
  localparam int PAGE = 4096;
  localparam int MSS = 1024;
  localparam int GAP = 700;

  // Offset 0 starts a page
  localparam bit [31:0] CLIENT_ISN = 32'h2468_AFFF;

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

    pkt.src = 128'(32'h0A82_0001);
    pkt.dst = 128'(32'h0A83_0001);
    pkt.sport = 16'd47000;
    pkt.dport = 16'd873;
    conn = new(pkt, CLIENT_ISN, 32'h0765_4321);
    stream = ref_filler(6 * PAGE);
    put(conn.syn());
    put(conn.syn_ack());
    put(conn.ack());

    // Acknowledgement point 100 bytes into the first page, and a frame held
    // at the start of the fifth page
    send(client_data(0, MSS));
    send(server_ack(100));
    send(client_data(WINDOW * PAGE, MSS));

    // The in-order bytes fill the four pages of the window exactly. The
    // held frame is then read back and delivered, and the acknowledgement
    // point moves up one page so that it fits.
    for (int at = MSS; at < WINDOW * PAGE; at += MSS) send(client_data(at, MSS));

    // Below the moved point a resend leaves stripped, and at it a resend is
    // compared with the copy
    send(client_data(200, MSS));
    send(client_data(PAGE + 100, MSS));
    send(client_data(PAGE + 100, MSS, 1'b1));
    send(server_ack(WINDOW * PAGE + MSS));

    settle(3000);
    ret_check();
    check_stripped();
    sb.note($sformatf(
            "retained copy: %0d slides, %0d stripped, %0d conflicts, peak %0d pages",
            model.retain.counter(
                INDEX_RETAIN_SLIDES
            ),
            model.retain.counter(
                INDEX_STRIPPED
            ),
            model.retain.counter(
                INDEX_RETAIN_CONFLICTS
            ),
            model.retain.peak_pages
            ));
    if (model.retain.counter(INDEX_RETAIN_SLIDES) != 1) begin
      sb.error($sformatf(
               "the model slid the acknowledgement point %0d times, the test expects 1",
               model.retain.counter(
                   INDEX_RETAIN_SLIDES
               )
               ));
    end
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
