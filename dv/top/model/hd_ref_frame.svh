// =============================================================================
// hd_ref_frame.svh: hashes, checksums and the frame builder
// =============================================================================

// -----------------------------------------------------------------------------
// Hashes
// -----------------------------------------------------------------------------

// zlib crc32: reflected polynomial, preset and final inversion
function automatic bit [31:0] ref_crc32(bytes_t data);
  bit [31:0] crc = 32'hFFFF_FFFF;
  foreach (data[i]) begin
    crc ^= 32'(data[i]);
    for (int b = 0; b < 8; b++) begin
      crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
  end
  return ~crc;
endfunction

// Secret bit 0 is bit 31 of word 0
function automatic bit [31:0] ref_toeplitz(bytes_t data, bit [31:0] secret[12]);
  bit [383:0] bits;
  bit [ 31:0] hash = '0;
  for (int w = 0; w < 12; w++) begin
    bits[383-32*w-:32] = secret[w];
  end
  for (int i = 0; i < 8 * data.size(); i++) begin
    if (data[i/8][7-(i%8)]) begin
      hash ^= bits[383-i-:32];
    end
  end
  return hash;
endfunction

// -----------------------------------------------------------------------------
// Byte helpers
// -----------------------------------------------------------------------------

function automatic int get16(bytes_t data, int at);
  return (int'(data[at]) << 8) | int'(data[at+1]);
endfunction

function automatic bit [31:0] get32(bytes_t data, int at);
  return {data[at], data[at+1], data[at+2], data[at+3]};
endfunction

function automatic void put16(ref bytes_t data, input int at, input bit [15:0] value);
  data[at]   = value[15:8];
  data[at+1] = value[7:0];
endfunction

function automatic void put32(ref bytes_t data, input int at, input bit [31:0] value);
  for (int i = 0; i < 4; i++) begin
    data[at+i] = value[31-8*i-:8];
  end
endfunction

function automatic void push16(ref bytes_t data, input bit [15:0] value);
  data.push_back(value[15:8]);
  data.push_back(value[7:0]);
endfunction

function automatic void push32(ref bytes_t data, input bit [31:0] value);
  for (int i = 0; i < 4; i++) begin
    data.push_back(value[31-8*i-:8]);
  end
endfunction

function automatic bytes_t str_bytes(string text);
  bytes_t data;
  for (int i = 0; i < text.len(); i++) begin
    data.push_back(text[i]);
  end
  return data;
endfunction

// One's-complement sum of data[first +: count], folded to 16 bits
function automatic bit [31:0] ones_sum(bytes_t data, int first, int count, bit [31:0] sum = 0);
  for (int i = 0; i < count; i += 2) begin
    bit [15:0] word = {data[first+i], (i + 1 < count) ? data[first+i+1] : 8'h00};
    sum += 32'(word);
  end
  while (sum[31:16] != 0) begin
    sum = 32'(sum[15:0]) + 32'(sum[31:16]);
  end
  return sum;
endfunction

// Where the final destination of an IPv6 frame sits: the header's
// destination, or in transit (segments left not zero) the routing header's
// last address, which is segment 0 of a segment routing header
function automatic int final_dst_at(bytes_t data, int ip);
  int at = ip + 40;
  int next = int'(data[ip+6]);
  int dst = ip + 24;
  for (int n = 0; n < 2 && (next == 0 || next == 43 || next == 60); n++) begin
    int ext_len;
    if (at + 8 > data.size()) break;
    ext_len = 8 * (int'(data[at+1]) + 1);
    if (next == 43 && data[at+3] != 0 && ext_len >= 24 && at + ext_len <= data.size()) begin
      dst = (data[at+2] == 8'd4) ? at + 8 : at + ext_len - 16;
    end
    next = int'(data[at]);
    at += ext_len;
  end
  return dst;
endfunction

// Pseudo-header sum of an L4 segment of the given length
function automatic bit [31:0] pseudo_sum(bytes_t data, int ip, bit ipv6, int proto, int length);
  bit [31:0] sum;
  if (ipv6) begin
    sum = ones_sum(data, ip + 8, 16);
    sum = ones_sum(data, final_dst_at(data, ip), 16, sum);
    sum += 32'(length[31:16]) + 32'(length[15:0]) + 32'(proto);
  end else begin
    sum = ones_sum(data, ip + 12, 8);
    sum += 32'(proto) + 32'(length[15:0]);
  end
  return sum;
endfunction

// -----------------------------------------------------------------------------
// Frame builder
// -----------------------------------------------------------------------------

class hd_ref_pkt;
  bit             ipv6;
  bit     [127:0] src;
  bit     [127:0] dst;
  bit     [ 15:0] sport;
  bit     [ 15:0] dport;
  bit     [  7:0] proto;
  bit     [ 15:0] tpid      [$];
  bit     [ 11:0] vid       [$];
  bit     [  7:0] ext_type  [$];
  int             ext_words;
  bit     [ 31:0] seq;
  bit     [ 31:0] ack;
  bit     [  7:0] flags;
  bit     [ 15:0] window;
  int             wscale;
  bit             ts_valid;
  bit     [ 31:0] ts_value;
  bit     [ 31:0] ts_echo;
  bit     [  7:0] ttl;
  bytes_t         payload;
  int             min_len;

  function new();
    proto   = 8'd17;
    window  = 16'hFFFF;
    wscale  = -1;
    ttl     = 8'd64;
    min_len = MIN_FRAME_BYTES;
  endfunction

  function hd_ref_pkt clone();
    hd_ref_pkt copy = new();
    copy.ipv6      = ipv6;
    copy.src       = src;
    copy.dst       = dst;
    copy.sport     = sport;
    copy.dport     = dport;
    copy.proto     = proto;
    copy.tpid      = tpid;
    copy.vid       = vid;
    copy.ext_type  = ext_type;
    copy.ext_words = ext_words;
    copy.seq       = seq;
    copy.ack       = ack;
    copy.flags     = flags;
    copy.window    = window;
    copy.wscale    = wscale;
    copy.ts_valid  = ts_valid;
    copy.ts_value  = ts_value;
    copy.ts_echo   = ts_echo;
    copy.ttl       = ttl;
    copy.payload   = payload;
    copy.min_len   = min_len;
    return copy;
  endfunction

  // The same connection seen from the other end
  function hd_ref_pkt reply();
    hd_ref_pkt copy = clone();
    copy.src   = dst;
    copy.dst   = src;
    copy.sport = dport;
    copy.dport = sport;
    copy.payload.delete();
    return copy;
  endfunction

  function bytes_t build();
    bytes_t data;
    int ip;
    int l4;
    int l4_len;
    int next_header;
    bytes_t options;
    bit [31:0] sum;

    // Ethernet and tags
    push32(data, 32'h0200_0000);
    push16(data, 16'h0001);
    push32(data, 32'h0200_0000);
    push16(data, 16'h0002);
    foreach (tpid[i]) begin
      push16(data, tpid[i]);
      push16(data, {4'h0, vid[i]});
    end
    push16(data, ipv6 ? 16'h86DD : 16'h0800);
    ip = data.size();

    // TCP options: window scale, then timestamps
    if (proto == 8'd6) begin
      if (wscale >= 0) begin
        push32(options, {8'h01, 8'h03, 8'h03, 8'(wscale)});
      end
      if (ts_valid) begin
        options.push_back(8'h01);
        options.push_back(8'h01);
        options.push_back(8'h08);
        options.push_back(8'h0A);
        push32(options, ts_value);
        push32(options, ts_echo);
      end
    end
    l4_len = ((proto == 8'd6) ? 20 + options.size() : (proto == 8'd17) ? 8 : 0) + payload.size();

    // IP header
    if (ipv6) begin
      push32(data, 32'h6000_0000);
      push16(data, 16'(l4_len + 8 * (ext_words + 1) * ext_type.size()));
      data.push_back((ext_type.size() > 0) ? ext_type[0] : proto);
      data.push_back(ttl);
      for (int i = 0; i < 4; i++) push32(data, src[127-32*i-:32]);
      for (int i = 0; i < 4; i++) push32(data, dst[127-32*i-:32]);
      foreach (ext_type[i]) begin
        next_header = (i + 1 < ext_type.size()) ? int'(ext_type[i+1]) : int'(proto);
        data.push_back(8'(next_header));
        data.push_back(8'(ext_words));
        push32(data, 32'h0104_0000);
        push16(data, 16'h0000);
        repeat (ext_words) begin
          push32(data, {8'h01, 8'h06, 16'h0000});
          push32(data, 32'h0000_0000);
        end
      end
    end else begin
      push32(data, {16'h4500, 16'(20 + l4_len)});
      push32(data, 32'h0000_4000);
      data.push_back(ttl);
      data.push_back(proto);
      push16(data, 16'h0000);
      push32(data, src[31:0]);
      push32(data, dst[31:0]);
      sum = ~ones_sum(data, ip, 20);
      put16(data, ip + 10, sum[15:0]);
    end
    l4 = data.size();

    // L4 header and payload
    if (proto == 8'd6) begin
      push16(data, sport);
      push16(data, dport);
      push32(data, seq);
      push32(data, ack);
      data.push_back(8'((5 + options.size() / 4) << 4));
      data.push_back(flags);
      push16(data, window);
      push32(data, 32'h0);
      foreach (options[i]) data.push_back(options[i]);
    end else if (proto == 8'd17) begin
      push16(data, sport);
      push16(data, dport);
      push16(data, 16'(l4_len));
      push16(data, 16'h0000);
    end
    foreach (payload[i]) data.push_back(payload[i]);
    if (proto == 8'd6 || proto == 8'd17) begin
      sum = pseudo_sum(data, ip, ipv6, int'(proto), l4_len);
      sum = ones_sum(data, l4, l4_len, sum);
      sum = 32'(~sum[15:0]);
      if (proto == 8'd17 && sum[15:0] == 16'h0000) begin
        sum = 32'hFFFF;
      end
      put16(data, l4 + ((proto == 8'd6) ? 16 : 6), sum[15:0]);
    end
    while (data.size() < min_len) begin
      data.push_back(8'h00);
    end
    return data;
  endfunction
endclass

// Rewrites the IPv4 header checksum of a frame whose header was edited
function automatic void fix_ip_csum(ref bytes_t data, input int ip);
  bit [31:0] sum;
  int header = 4 * int'(data[ip][3:0]);
  put16(data, ip + 10, 16'h0000);
  sum = ~ones_sum(data, ip, (header < 20) ? 20 : header);
  put16(data, ip + 10, sum[15:0]);
endfunction

// -----------------------------------------------------------------------------
// Case files
// -----------------------------------------------------------------------------

// A case file line is "F <hex>" for a frame; other lines are returned as they
// are. Lines starting with # are skipped.
function automatic bit read_case_file(string path, ref bytes_t frames[$], ref string lines[$]);
  int fd;
  string line;
  fd = $fopen(path, "r");
  if (fd == 0) begin
    return 1'b0;
  end
  while ($fgets(
      line, fd
  ) != 0) begin
    while (line.len() > 0 && (line[line.len()-1] == "\n" || line[line.len()-1] == 8'h0D)) begin
      line = line.substr(0, line.len() - 2);
    end
    if (line.len() == 0 || line[0] == "#") begin
      continue;
    end
    if (line.len() > 2 && line[0] == "F" && line[1] == " ") begin
      bytes_t data;
      for (int i = 2; i + 1 < line.len(); i += 2) begin
        data.push_back(8'(line.substr(i, i + 1).atohex()));
      end
      frames.push_back(data);
    end else begin
      lines.push_back(line);
    end
  end
  $fclose(fd);
  return 1'b1;
endfunction

// -----------------------------------------------------------------------------
// TCP connection builder
// -----------------------------------------------------------------------------

// Keeps both ends' sequence numbers; client is the template's source
class hd_ref_conn;
  hd_ref_pkt client;
  hd_ref_pkt server;
  bit [31:0] client_seq;
  bit [31:0] server_seq;
  bit [31:0] client_isn;
  bit [31:0] server_isn;

  function new(hd_ref_pkt ends, bit [31:0] first_client_seq, bit [31:0] first_server_seq);
    client = ends.clone();
    client.proto = 8'd6;
    client.payload.delete();
    server = client.reply();
    client_isn = first_client_seq;
    server_isn = first_server_seq;
    client_seq = client_isn;
    server_seq = server_isn;
  endfunction

  function bytes_t segment(bit from_server, bit [7:0] flags, bytes_t payload, bit [31:0] seq,
                           bit [31:0] ack);
    hd_ref_pkt pkt = from_server ? server : client;
    pkt.flags = flags;
    pkt.seq = seq;
    pkt.ack = ack;
    pkt.payload = payload;
    return pkt.build();
  endfunction

  function bytes_t syn();
    bytes_t data = segment(0, 8'h02, '{}, client_isn, 0);
    client_seq = client_isn + 1;
    return data;
  endfunction

  function bytes_t syn_ack();
    bytes_t data = segment(1, 8'h12, '{}, server_isn, client_seq);
    server_seq = server_isn + 1;
    return data;
  endfunction

  function bytes_t ack(bit from_server = 0);
    return from_server ? segment(1, 8'h10, '{}, server_seq, client_seq) :
        segment(0, 8'h10, '{}, client_seq, server_seq);
  endfunction

  // In-order data; the sequence number advances
  function bytes_t data(bit from_server, bytes_t payload);
    bytes_t frame;
    if (from_server) begin
      frame = segment(1, 8'h18, payload, server_seq, client_seq);
      server_seq += 32'(payload.size());
    end else begin
      frame = segment(0, 8'h18, payload, client_seq, server_seq);
      client_seq += 32'(payload.size());
    end
    return frame;
  endfunction

  // Data at a given offset from the direction's first byte, no advance
  function bytes_t data_at(bit from_server, bytes_t payload, int offset);
    return from_server ? segment(1, 8'h18, payload, server_isn + 1 + 32'(offset), client_seq) :
        segment(0, 8'h18, payload, client_isn + 1 + 32'(offset), server_seq);
  endfunction

  function bytes_t fin(bit from_server);
    bytes_t frame;
    if (from_server) begin
      frame = segment(1, 8'h11, '{}, server_seq, client_seq);
      server_seq += 1;
    end else begin
      frame = segment(0, 8'h11, '{}, client_seq, server_seq);
      client_seq += 1;
    end
    return frame;
  endfunction

  function bytes_t rst(bit from_server);
    return from_server ? segment(1, 8'h04, '{}, server_seq, 0) :
        segment(0, 8'h04, '{}, client_seq, 0);
  endfunction
endclass
