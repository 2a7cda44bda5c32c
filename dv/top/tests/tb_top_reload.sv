// =============================================================================
// tb_top_reload.sv: automaton reload under a flow idle in HBM
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_reload;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(4_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"

  // Both images start with a four-byte pattern, so the state after its first
  // three bytes has the same number in each; in the second image that state
  // completes a mirror pattern on the byte that ends the first image's pattern
  function automatic hd_ref_automaton image_of(string lead, int lead_action, string other);
    hd_ref_automaton image = new();
    image.add(str_bytes(lead), lead_action);
    image.add(str_bytes(other), 0);
    image.add(str_bytes("passwd="), 2);
    image.build();
    return image;
  endfunction

  function automatic int state_after(hd_ref_automaton image, string text);
    int hits[$];
    int state = 0;
    bytes_t data = str_bytes(text);
    foreach (data[i]) state = image.step(state, data[i], hits);
    return state;
  endfunction

  task automatic load_image(hd_ref_automaton image, bit [63:0] addr);
    bit [31:0] status;
    h.host_write(addr, image.image());
    csr_write64(CSR_LOAD_ADDR_LO, addr);
    h.csr_write(CSR_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_PAUSE) | (1 << CTRL_LOAD_START)));
    h.wait_cycles(10);
    wait_status(STATUS_LOAD_BUSY, 1'b0, 2_000_000, "second automaton load");
    h.csr_read(CSR_STATUS, status);
    if (status[STATUS_LOAD_REFUSED]) sb.error($sformatf("load refused, STATUS %08x", status));
    if (!status[STATUS_LOAD_DONE]) sb.error($sformatf("load not done, STATUS %08x", status));
  endtask

  task automatic run();
    hd_ref_automaton first_image = image_of("WXYZ", 0, "tack");
    hd_ref_automaton second_image = image_of("QRSZ", 1, "attack");
    hd_ref_pkt flow = new();
    hd_ref_pkt fresh = new();
    hd_ref_conn conn;
    hd_ref_pkt ends = new();
    bit [31:0] status;
    int hits[$];
    int prefix_state = state_after(first_image, "WXY");
    bit [31:0] loads_before;
    int reload_id;

    // The construction the test depends on
    void'(second_image.step(prefix_state, 8'h5A, hits));
    if (prefix_state != state_after(second_image, "QRS") || hits.size() != 1 || hits[0] != 0) begin
      sb = new("top_reload");
      sb.error($sformatf("images: prefix state %0d does not complete QRSZ in the second image",
                         prefix_state));
    end

    automaton = first_image;
    h.reset_dut();
    ref_start(10);
    h.csr_read(CSR_STATUS, status);
    loads_before = 32'(status[STATUS_LOAD_NUMBER+:LOAD_W]);

    // Flow F sees three bytes of WXYZ in each direction and goes idle; a TCP
    // connection does the same in its client direction
    flow.src = 128'(32'h0A60_0001);
    flow.dst = 128'(32'h0A61_0001);
    flow.sport = 16'd7000;
    flow.dport = 16'd7001;
    flow.payload = {ref_filler(40), str_bytes("WXY")};
    put(flow.build());
    flow = flow.reply();
    flow.payload = {ref_filler(25), str_bytes("WXY")};
    put(flow.build());
    flow = flow.reply();
    ends.src = 128'(32'h0A62_0001);
    ends.dst = 128'(32'h0A63_0001);
    ends.sport = 16'd7002;
    ends.dport = 16'd443;
    conn = new(ends, 32'h5000_0000, 32'h6000_0000);
    put(conn.syn());
    put(conn.syn_ack());
    put(conn.ack());
    put(conn.data(0, {ref_filler(60), str_bytes("WXY")}));
    settle(1000);

    // Pause, drain and load the second image, then resume
    h.csr_write(CSR_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_PAUSE)));
    wait_status(STATUS_DRAINED, 1'b1, 200_000, "drain before the reload");
    load_image(second_image, load_addr() + 64'h0010_0000);
    h.csr_read(CSR_STATUS, status);
    if (32'(status[STATUS_LOAD_NUMBER+:LOAD_W]) != ((loads_before + 1) & 32'hFF)) begin
      sb.error($sformatf("load number %0d after the reload, %0d before",
                         status[STATUS_LOAD_NUMBER+:LOAD_W], loads_before));
    end
    h.csr_write(CSR_CTRL, 32'(1 << CTRL_ENABLE));
    reload_id = next_id;

    // The next byte of each direction is Z: from the root it matches
    // nothing, from the kept state it would complete QRSZ. A fresh QRSZ
    // later in the same frames must be reported.
    flow.payload = {str_bytes("Z"), ref_filler(30), str_bytes("QRSZ"), ref_filler(5)};
    put(flow.build());
    flow = flow.reply();
    flow.payload = {str_bytes("Z"), ref_filler(12)};
    put(flow.build());
    put(conn.data(0, {str_bytes("Z"), ref_filler(50)}));
    put(conn.data(1, {ref_filler(9), str_bytes("attack")}));
    put(conn.data(0, {str_bytes("QRSZ"), ref_filler(3)}));

    // A flow that starts after the reload uses the second image
    fresh.src = 128'(32'h0A64_0001);
    fresh.dst = 128'(32'h0A65_0001);
    fresh.sport = 16'd7100;
    fresh.dport = 16'd7101;
    fresh.payload = {ref_filler(20), str_bytes("WXYZ"), str_bytes("QRSZ"), ref_filler(20)};
    put(fresh.build());
    settle(1000);

    // The model runs the frames before the reload on the first image and
    // the rest on the second
    foreach (h.rx_frames[i]) begin
      if (h.rx_frames[i].id == reload_id) model.reload(second_image);
      void'(model.process(h.rx_frames[i]));
    end
    ref_compare();
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
