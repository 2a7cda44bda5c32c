// =============================================================================
// hd_ref_parse.svh: parser, error classes and canonical key
// =============================================================================

// -----------------------------------------------------------------------------
// Register settings seen by the model
// -----------------------------------------------------------------------------

class hd_ref_cfg;
  bit                 enable;
  bit          [ 4:0] field_mask;
  bit          [ 7:0] min_ttl;
  bit          [12:0] err_drop;
  hd_verdict_e        untracked_verdict;
  hd_verdict_e        syn_data_verdict;
  bit                 window_check;
  bit                 disabled_drop;
  bit          [31:0] secret            [12];
  int                 table_bucket_bits;
  bit          [39:0] table_base;

  function new();
    enable = 1'b1;
    field_mask = 5'h1F;
    untracked_verdict = VERDICT_MIRROR;
    syn_data_verdict = VERDICT_FORWARD;
    table_bucket_bits = BUCKET_BITS;
    // The RSS sample secret of the common drivers, repeated
    secret = '{
        32'h6D5A_56DA,
        32'h255B_0EC2,
        32'h4167_253D,
        32'h43A3_8FB0,
        32'hD0CA_2BCB,
        32'hAE7B_30B4,
        32'h77CB_2DA3,
        32'h8030_F20C,
        32'h6A42_B73B,
        32'hBEAC_01FA,
        32'h6D5A_56DA,
        32'h255B_0EC2
    };
  endfunction

  function bit [31:0] policy();
    return {25'd0, disabled_drop, window_check, 1'b0, syn_data_verdict, untracked_verdict};
  endfunction
endclass

// -----------------------------------------------------------------------------
// Parsed frame
// -----------------------------------------------------------------------------

class hd_ref_desc;
  hd_err_e        err;
  int             frame_len;
  bit             ipv6;
  bit             is_tcp;
  bit             dir;
  bytes_t         key;
  hd_key_t        key_value;
  string          key_text;
  bit      [31:0] flow_id;
  bit      [31:0] toeplitz;
  int             bucket1;
  int             bucket2;
  bit      [ 3:0] fp;
  bit      [31:0] seq;
  bit      [31:0] ack;
  bit      [ 7:0] flags;
  bit      [15:0] window;
  int             wscale;
  bit      [ 7:0] ttl;
  int             payload_offset;
  int             payload_len;
  bytes_t         payload;

  function new();
    wscale = -1;
  endfunction
endclass

function automatic string key_to_text(bytes_t key);
  string text = "";
  foreach (key[i]) text = {text, $sformatf("%02x", key[i])};
  return text;
endfunction

// -----------------------------------------------------------------------------
// Parser
// -----------------------------------------------------------------------------

// Error classes are found in the order of the specification's table; each
// check below sets a flag, and the first set flag in that order wins.
function automatic hd_ref_desc ref_parse(bytes_t frame, hd_ref_cfg cfg);
  hd_ref_desc desc = new();
  int len = frame.size();
  int at;
  int ether_type;
  int tags = 0;
  bit [11:0] vlan[2] = '{12'd0, 12'd0};
  int ip;
  int ip_end;
  int l4;
  int l4_hdr;
  int proto;
  int extensions = 0;
  bit [127:0] src_addr;
  bit [127:0] dst_addr;
  bit [15:0] src_port;
  bit [15:0] dst_port;
  bit truncated = 0;
  bit hdr_long = 0;
  bit ext_chain = 0;
  bit length = 0;
  bit ip_csum = 0;
  bit fragment = 0;
  bit non_flow = 0;
  bit l4_csum = 0;
  bit land = 0;
  bit ttl_low = 0;
  bit [143:0] src_end;
  bit [143:0] dst_end;

  desc.frame_len = len;
  desc.err = ERR_NONE;
  if (len < MIN_FRAME_BYTES) begin
    desc.err = ERR_RUNT;
    return desc;
  end

  // Ethernet and up to two tags
  at = 12;
  ether_type = get16(frame, at);
  while ((ether_type == 'h8100 || ether_type == 'h88A8) && tags < 2) begin
    vlan[tags] = 12'(get16(frame, at + 2));
    tags++;
    at += 4;
    ether_type = get16(frame, at);
  end
  ip = at + 2;
  if (ether_type != 'h0800 && ether_type != 'h86DD) begin
    desc.err = ERR_NON_IP;
    return desc;
  end
  desc.ipv6 = (ether_type == 'h86DD);
  if (frame[ip][7:4] != (desc.ipv6 ? 4'd6 : 4'd4)) begin
    desc.err = ERR_NON_IP;
    return desc;
  end

  // IP header
  if (!desc.ipv6) begin
    int ihl = int'(frame[ip][3:0]);
    int ihl_bytes = (ihl < 5) ? 20 : 4 * ihl;
    if (ip + ihl_bytes > len) begin
      desc.err = ERR_TRUNCATED;
      return desc;
    end
    length |= (ihl < 5);
    ip_end = ip + get16(frame, ip + 2);
    desc.ttl = frame[ip+8];
    proto = int'(frame[ip+9]);
    fragment = frame[ip+6][5] || ({frame[ip+6][4:0], frame[ip+7]} != 0);
    ip_csum = (ones_sum(frame, ip, ihl_bytes) != 32'hFFFF);
    src_addr = 128'(get32(frame, ip + 12));
    dst_addr = 128'(get32(frame, ip + 16));
    l4 = ip + ihl_bytes;
  end else begin
    if (ip + 40 > len) begin
      desc.err = ERR_TRUNCATED;
      return desc;
    end
    ip_end = ip + 40 + get16(frame, ip + 4);
    proto = int'(frame[ip+6]);
    desc.ttl = frame[ip+7];
    for (int i = 0; i < 16; i++) begin
      src_addr[127-8*i-:8] = frame[ip+8+i];
      dst_addr[127-8*i-:8] = frame[ip+24+i];
    end
    l4 = ip + 40;
    while (proto == 0 || proto == 43 || proto == 60 || proto == 44) begin
      int ext_len;
      if (extensions == 2) begin
        ext_chain = 1;
        break;
      end
      if (l4 + 8 > len) begin
        desc.err = ERR_TRUNCATED;
        return desc;
      end
      fragment |= (proto == 44);
      ext_len = (proto == 44) ? 8 : 8 * (int'(frame[l4+1]) + 1);
      if (l4 + ext_len > len) begin
        desc.err = ERR_TRUNCATED;
        return desc;
      end
      proto = int'(frame[l4]);
      l4 += ext_len;
      extensions++;
    end
  end

  // L4 header
  non_flow = (proto != 6 && proto != 17);
  l4_hdr   = 0;
  if (!ext_chain && !non_flow) begin
    if (proto == 6) begin
      int offset_words;
      if (l4 + 20 > len) begin
        desc.err = ERR_TRUNCATED;
        return desc;
      end
      offset_words = int'(frame[l4+12][7:4]);
      length |= (offset_words < 5);
      l4_hdr = (offset_words < 5) ? 20 : 4 * offset_words;
    end else begin
      l4_hdr = 8;
    end
    if (l4 + l4_hdr > len) begin
      desc.err = ERR_TRUNCATED;
      return desc;
    end
    hdr_long = (l4 + l4_hdr >= MAX_HEADER_BYTES);
    length |= (l4 + l4_hdr > ip_end);
    if (proto == 17) begin
      length |= (get16(frame, l4 + 4) != ip_end - l4);
    end
  end
  length |= (ip_end > len) || (len > MAX_FRAME_BYTES);

  if (hdr_long) begin
    desc.err = ERR_HDR_LONG;
  end else if (ext_chain) begin
    desc.err = ERR_EXT_CHAIN;
  end else if (length) begin
    desc.err = ERR_LENGTH;
  end else if (ip_csum && !desc.ipv6) begin
    desc.err = ERR_IP_CSUM;
  end else if (fragment) begin
    desc.err = ERR_FRAGMENT;
  end else if (non_flow) begin
    desc.err = ERR_NON_FLOW;
  end
  if (desc.err != ERR_NONE) begin
    return desc;
  end

  // Checksum, land and TTL
  begin
    bit [31:0] sum = pseudo_sum(frame, ip, desc.ipv6, proto, ip_end - l4);
    sum = ones_sum(frame, l4, ip_end - l4, sum);
    l4_csum = (sum != 32'hFFFF);
    if (proto == 17 && !desc.ipv6 && get16(frame, l4 + 6) == 0) begin
      l4_csum = 0;
    end
  end
  src_port = 16'(get16(frame, l4));
  dst_port = 16'(get16(frame, l4 + 2));
  land = (src_addr == dst_addr) && (src_port == dst_port);
  ttl_low = (desc.ttl < cfg.min_ttl);
  if (l4_csum) begin
    desc.err = ERR_L4_CSUM;
  end else if (land) begin
    desc.err = ERR_LAND;
  end else if (ttl_low) begin
    desc.err = ERR_TTL;
  end

  // Flow fields
  desc.is_tcp = (proto == 6);
  desc.payload_offset = l4 + l4_hdr;
  desc.payload_len = ip_end - desc.payload_offset;
  for (int i = 0; i < desc.payload_len; i++) begin
    desc.payload.push_back(frame[desc.payload_offset+i]);
  end
  if (desc.is_tcp) begin
    int opt = l4 + 20;
    desc.seq = get32(frame, l4 + 4);
    desc.ack = get32(frame, l4 + 8);
    desc.flags = frame[l4+13];
    desc.window = 16'(get16(frame, l4 + 14));
    while (opt < l4 + l4_hdr) begin
      int kind = int'(frame[opt]);
      if (kind == 0) break;
      if (kind == 1) begin
        opt++;
        continue;
      end
      if (opt + 1 >= l4 + l4_hdr || frame[opt+1] < 2) break;
      if (kind == 3 && frame[opt+1] == 3 && opt + 2 < l4 + l4_hdr) begin
        desc.wscale = (frame[opt+2] > 14) ? 14 : int'(frame[opt+2]);
      end
      opt += int'(frame[opt+1]);
    end
  end

  // Canonical key under the field mask
  if (!cfg.field_mask[MASK_ADDRESSES]) begin
    src_addr = '0;
    dst_addr = '0;
  end
  if (!cfg.field_mask[MASK_PORTS]) begin
    src_port = '0;
    dst_port = '0;
  end
  if (!cfg.field_mask[MASK_OUTER_VLAN]) vlan[0] = '0;
  if (!cfg.field_mask[MASK_INNER_VLAN]) vlan[1] = '0;
  src_end = {src_addr, src_port};
  dst_end = {dst_addr, dst_port};
  desc.dir = (src_end > dst_end);
  desc.key_value.ip_version = desc.ipv6 ? 8'd6 : 8'd4;
  desc.key_value.addr_low = desc.dir ? dst_addr : src_addr;
  desc.key_value.addr_high = desc.dir ? src_addr : dst_addr;
  desc.key_value.port_low = desc.dir ? dst_port : src_port;
  desc.key_value.port_high = desc.dir ? src_port : dst_port;
  desc.key_value.protocol = cfg.field_mask[MASK_PROTOCOL] ? 8'(proto) : 8'd0;
  desc.key_value.outer_vlan = vlan[0];
  desc.key_value.inner_vlan = vlan[1];
  for (int i = 0; i < KEY_BYTES; i++) begin
    desc.key.push_back(desc.key_value[KEY_W-1-8*i-:8]);
  end
  desc.key_text = key_to_text(desc.key);
  desc.flow_id = ref_crc32(desc.key);
  desc.toeplitz = ref_toeplitz(desc.key, cfg.secret);
  desc.bucket1 = int'(desc.flow_id & ((32'd1 << cfg.table_bucket_bits) - 1));
  desc.bucket2 = int'(desc.toeplitz & ((32'd1 << cfg.table_bucket_bits) - 1));
  desc.fp = (desc.toeplitz[31:28] == 0) ? 4'd8 : desc.toeplitz[31:28];
  return desc;
endfunction
