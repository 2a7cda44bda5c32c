// =============================================================================
// tb_top_malformed.sv: every error class beside live flows
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_malformed;
  `HD_TOP_HARNESS(#(
      .TABLE_BUCKET_BITS(10),
      .MAX_CYCLES       (4_000_000)
  ))

  `include "dv/top/tests/hd_ref_test.svh"

hd_ref_pkt flows[6];

  function automatic hd_ref_pkt base_pkt(int number, bit tcp, bit ipv6);
    hd_ref_pkt pkt = new();
    pkt.ipv6 = ipv6;
    pkt.src = ipv6 ? {96'h2001_0DB8_0000_0000_0000_0009, 32'(number)} : 128'(32'h0A09_0000 + number);
    pkt.dst = ipv6 ? {96'h2001_0DB8_0000_0000_0000_000A, 32'h1} : 128'(32'h0A0A_0001);
    pkt.sport = 16'(7000 + number);
    pkt.dport = 16'd8080;
    pkt.proto = tcp ? 8'd6 : 8'd17;
    pkt.payload = ref_filler(40);
    return pkt;
  endfunction

  // Malformed variants of the live flows' own frames, so a context that a
  // bypass frame touched would show in the table
  function automatic void malformed(int flow, ref bytes_t frames[$]);
    hd_ref_pkt pkt = flows[flow].clone();
    bytes_t data;
    int ip = 14;

    // Runt
    data = pkt.build();
    frames.push_back(data[0:58]);
    // Not IP, and a version nibble that does not match
    data = pkt.build();
    put16(data, 12, 16'h0806);
    frames.push_back(data);
    data = pkt.build();
    data[ip][7:4] = pkt.ipv6 ? 4'd4 : 4'd6;
    frames.push_back(data);
    // Truncated L4 header behind two tags
    begin : tagged_block
      hd_ref_pkt stacked = pkt.clone();
      stacked.tpid = '{16'h88A8, 16'h8100};
      stacked.vid  = '{12'd5, 12'd6};
      stacked.payload.delete();
      stacked.proto = 8'd6;
      stacked.min_len = 0;
      data = stacked.build();
      frames.push_back(data[0:59]);
    end
    // Header too long and extension chain
    begin : ipv6_block
      hd_ref_pkt six = pkt.clone();
      six.ipv6 = 1'b1;
      six.src = {96'h2001_0DB8_0000_0000_0000_0009, 32'(flow)};
      six.dst = {96'h2001_0DB8_0000_0000_0000_000A, 32'h1};
      six.ext_type = '{8'd0, 8'd60};
      six.ext_words = 13;
      frames.push_back(six.build());
      six.ext_type  = '{8'd0, 8'd60, 8'd43};
      six.ext_words = 0;
      frames.push_back(six.build());
    end
    // Lengths
    data = pkt.build();
    put16(data, ip + (pkt.ipv6 ? 4 : 2), 16'(get16(data, ip + (pkt.ipv6 ? 4 : 2)) + 200));
    if (!pkt.ipv6) fix_ip_csum(data, ip);
    frames.push_back(data);
    begin : udp_block
      hd_ref_pkt udp = pkt.clone();
      udp.proto = 8'd17;
      data = udp.build();
      put16(data, ip + (udp.ipv6 ? 40 : 20) + 4, 16'd20);
      frames.push_back(data);
      udp.payload = ref_filler(9800);
      frames.push_back(udp.build());
    end
    begin : tcp_block
      hd_ref_pkt tcp = pkt.clone();
      tcp.proto = 8'd6;
      data = tcp.build();
      data[ip+(tcp.ipv6?40 : 20)+12] = 8'h40;
      frames.push_back(data);
    end
    // Checksums
    if (!pkt.ipv6) begin
      data = pkt.build();
      data[ip+10] ^= 8'h5A;
      frames.push_back(data);
      data = pkt.build();
      data[ip] = 8'h44;
      frames.push_back(data);
    end
    data = pkt.build();
    data[data.size()-3] ^= 8'h01;
    frames.push_back(data);
    // Fragments, other protocols, land and TTL
    if (!pkt.ipv6) begin
      data = pkt.build();
      data[ip+6] = 8'h20;
      fix_ip_csum(data, ip);
      frames.push_back(data);
    end else begin
      hd_ref_pkt frag = pkt.clone();
      frag.ext_type = '{8'd44};
      frames.push_back(frag.build());
    end
    begin : variant_block
      hd_ref_pkt variant = pkt.clone();
      variant.proto = 8'd1;
      frames.push_back(variant.build());
      variant = pkt.clone();
      variant.dst = variant.src;
      variant.dport = variant.sport;
      frames.push_back(variant.build());
      variant = pkt.clone();
      variant.ttl = 8'd2;
      frames.push_back(variant.build());
    end
  endfunction

  task automatic run();
    bytes_t bad[$];
    h.reset_dut();
    cfg = new();
    cfg.min_ttl = 8'd5;
    cfg.err_drop = 13'b1_0010_1010_0110;
    ref_start(10);

    for (int f = 0; f < 6; f++) flows[f] = base_pkt(f, f % 2, f >= 3);
    for (int f = 0; f < 6; f++) malformed(f, bad);

    // Live flows, then every malformed frame interleaved with more of them
    for (int f = 0; f < 6; f++) put(flows[f].build());
    foreach (bad[i]) begin
      put(bad[i]);
      if (i % 4 == 0) begin
        hd_ref_pkt pkt = flows[(i/4)%6].reply();
        pkt.payload = ref_filler(20 + i);
        put(pkt.build());
      end
    end
    for (int f = 0; f < 6; f++) begin
      flows[f].payload = {ref_filler(8), automaton.patterns[2]};
      put(flows[f].build());
    end

    settle(1000);
    ref_check();
    for (int n = 1; n < ERR_CLASSES; n++) begin
      if (model.counters[int'(CNT_ERR_BASE)+n] == 0) sb.error($sformatf("class %0d not sent", n));
    end
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
