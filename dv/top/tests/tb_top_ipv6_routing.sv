// =============================================================================
// tb_top_ipv6_routing.sv: IPv6 flows with a routing header in transit
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_ipv6_routing;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(2_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"

  localparam int CONNECTIONS = 4;
  localparam int UDP_FLOWS = 4;
  localparam int IP_AT = 14;
  localparam int EXT_AT = IP_AT + 40;

  int routed_frames = 0;
  int occurrences = 0;

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------

  // Final destination of each endpoint, a home address behind the header's
  // care-of address
  function automatic bit [127:0] home_of(bit [127:0] address);
    return {16'h2001, 16'h0DB8, 16'h00F0, address[79:0]};
  endfunction

  // Inserts a type 2 routing header (segments left 1, the final destination
  // as its one address), after a destination-options header when asked, and
  // writes the checksum a sender computes over the final destination. The
  // sum is taken here from the frame's bytes and not from the model.
  function automatic bytes_t routed(bytes_t frame, bit dest_options);
    bytes_t out;
    bytes_t ext;
    bit [127:0] source;
    bit [127:0] final_dst;
    int proto = int'(frame[IP_AT+6]);
    int l4_len = get16(frame, IP_AT + 4);
    int sum_at = EXT_AT + ((proto == 6) ? 16 : 6);
    int l4;
    bit [31:0] sum = 0;
    for (int i = 0; i < 16; i++) begin
      source[127-8*i-:8] = frame[IP_AT+8+i];
      final_dst[127-8*i-:8] = frame[IP_AT+24+i];
    end
    final_dst = home_of(final_dst);

    if (dest_options) begin
      ext.push_back(8'd43);
      ext.push_back(8'd0);
      push32(ext, 32'h0104_0000);
      push16(ext, 16'h0000);
    end
    ext.push_back(8'(proto));
    ext.push_back(8'd2);
    ext.push_back(8'd2);
    ext.push_back(8'd1);
    push32(ext, 32'h0000_0000);
    for (int i = 0; i < 4; i++) push32(ext, final_dst[127-32*i-:32]);

    for (int i = 0; i < EXT_AT; i++) out.push_back(frame[i]);
    foreach (ext[i]) out.push_back(ext[i]);
    for (int i = EXT_AT; i < EXT_AT + l4_len; i++) out.push_back(frame[i]);
    put16(out, IP_AT + 4, 16'(l4_len + ext.size()));
    out[IP_AT+6] = dest_options ? 8'd60 : 8'd43;

    // Pseudo-header of RFC 8200, section 8.1
    l4 = EXT_AT + ext.size();
    put16(out, l4 + sum_at - EXT_AT, 16'h0000);
    for (int i = 0; i < 8; i++) sum += 32'(source[127-16*i-:16]) + 32'(final_dst[127-16*i-:16]);
    sum += 32'(l4_len) + 32'(proto);
    for (int i = 0; i < l4_len; i += 2) begin
      sum += 32'({out[l4+i], (i + 1 < l4_len) ? out[l4+i+1] : 8'h00});
    end
    while (sum[31:16] != 0) sum = 32'(sum[15:0]) + 32'(sum[31:16]);
    sum = 32'(~sum[15:0]);
    if (proto == 17 && sum[15:0] == 16'h0000) sum = 32'hFFFF;
    put16(out, l4 + sum_at - EXT_AT, sum[15:0]);
    return out;
  endfunction

  task automatic put_routed(bytes_t frame, bit dest_options);
    routed_frames++;
    put(routed(frame, dest_options));
  endtask

  // Filler with one literal at the given place; "attack" also holds "tack"
  function automatic bytes_t payload_with(int length, int pattern, int at);
    bytes_t data = ref_filler(length);
    bytes_t literal = automaton.patterns[pattern];
    foreach (literal[k]) data[at+k] = literal[k];
    occurrences += (pattern == 0) ? 2 : 1;
    return data;
  endfunction

  // ---------------------------------------------------------------------------
  // Flows
  // ---------------------------------------------------------------------------

  task automatic tcp_connection(int number);
    hd_ref_pkt ends = new();
    hd_ref_conn conn;
    bit options = number[0];
    ends.ipv6 = 1'b1;
    ends.src = {96'h2001_0DB8_0000_0000_0000_00C0, 32'(number + 1)};
    ends.dst = {96'h2001_0DB8_0000_0000_0000_00C1, 32'h1};
    ends.sport = 16'(33000 + number);
    ends.dport = 16'd443;
    conn = new(ends, 32'h0500_0000 * (number + 1), 32'h6100_0000 + 32'(number));
    put_routed(conn.syn(), options);
    put_routed(conn.syn_ack(), options);
    put_routed(conn.ack(), options);
    put_routed(conn.data(0, payload_with(300, 0, 40 + 20 * number)), options);
    put_routed(conn.data(1, payload_with(500, 2, 200)), options);
    put_routed(conn.data(0, payload_with(120, 3, 10)), options);
    put_routed(conn.ack(1), options);
  endtask

  task automatic udp_flow(int number);
    hd_ref_pkt pkt = new();
    bit options = !number[0];
    pkt.ipv6 = 1'b1;
    pkt.src = {96'h2001_0DB8_0000_0000_0000_00D0, 32'(number + 1)};
    pkt.dst = {96'h2001_0DB8_0000_0000_0000_00D1, 32'h1};
    pkt.sport = 16'(6000 + number);
    pkt.dport = 16'd5353;
    pkt.payload = payload_with(80, 1, 30);
    put_routed(pkt.build(), options);
    pkt = pkt.reply();
    pkt.payload = payload_with(200, 0, 150);
    put_routed(pkt.build(), options);
    pkt = pkt.reply();
    pkt.payload = ref_filler(64);
    put_routed(pkt.build(), options);
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  task automatic run();
    int model_hits = 0;
    h.reset_dut();
    ref_start(10);

    for (int c = 0; c < CONNECTIONS; c++) tcp_connection(c);
    for (int f = 0; f < UDP_FLOWS; f++) udp_flow(f);
    settle(1000);
    ref_check();

    // The model's view must be that of the case before it is trusted
    foreach (model.blocks[b]) model_hits += model.blocks[b].pattern.size();
    if (model_hits != occurrences) begin
      sb.error($sformatf("model reports %0d hits, %0d occurrences placed", model_hits, occurrences));
    end
    if (model.counters[CNT_ERR_BASE+ERR_L4_CSUM] != 0) begin
      sb.error($sformatf("model classes %0d frames L4_CSUM",
                         model.counters[CNT_ERR_BASE+ERR_L4_CSUM]));
    end
    if (counters[CNT_ERR_BASE+ERR_L4_CSUM] != 0 || counters[CNT_BYPASS_FRAMES] != 0) begin
      sb.error($sformatf("ERR_L4_CSUM %0d and BYPASS_FRAMES %0d of %0d routed frames",
                         counters[CNT_ERR_BASE+ERR_L4_CSUM], counters[CNT_BYPASS_FRAMES],
                         routed_frames));
    end
    sb.note($sformatf("%0d routed frames, %0d occurrences, %0d hits written, cycle %0d",
                      routed_frames, occurrences, counters[CNT_HITS], h.cycles));
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
