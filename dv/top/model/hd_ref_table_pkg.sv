// =============================================================================
// hd_ref_table_pkg.sv: preloaded flow records and the half-open table
// =============================================================================

`timescale 1ns / 1ps

package hd_ref_table_pkg;
  import hd_pkg::*;
  import hd_tb_pkg::*;
  import hd_ref_pkg::*;

  // ---------------------------------------------------------------------------
  // Flow numbers
  // ---------------------------------------------------------------------------

  // Flow n runs between 10.0.0.0 + n and a server in 172.16.0.0/16, so the
  // client is always the low endpoint (direction 0). Even numbers are UDP
  // unless every flow is TCP.
  function automatic bit [31:0] ref_mix32(int number, int salt);
    bit [31:0] value = 32'(number) * 32'h9E37_79B1 + 32'(salt) * 32'h85EB_CA6B;
    value ^= value >> 15;
    value *= 32'h2C1B_3C6D;
    value ^= value >> 12;
    return value;
  endfunction

  class hd_ref_preload;
    hd_ref_cfg   cfg;
    int          flows;
    bit          all_tcp;
    int          mirror_every;
    int          drop_every;
    int          load;
    bit    [7:0] slot_used [];
    int          slot_of   [];
    int          placed    [$];
    int          unplaced;

    function new(hd_ref_cfg settings, int count, bit tcp_only, int load_number);
      cfg = settings;
      flows = count;
      all_tcp = tcp_only;
      load = load_number;
      slot_used = new[(2 << cfg.table_bucket_bits) / 8];
      slot_of = new[count];
    endfunction

    function bit is_tcp(int number);
      return all_tcp || number[0];
    endfunction

    function hd_ref_pkt endpoints(int number);
      hd_ref_pkt pkt = new();
      pkt.src   = 128'(32'h0A00_0000 + 32'(number));
      pkt.dst   = 128'({16'hAC10, 16'(ref_mix32(number, 1))});
      pkt.sport = 16'(1024 + number % 60000);
      pkt.dport = is_tcp(number) ? 16'd443 : 16'd4791;
      pkt.proto = is_tcp(number) ? 8'd6 : 8'd17;
      return pkt;
    endfunction

    // Key, flow ID, buckets and fingerprint without building a frame, in the
    // field order of the canonical key
    function hd_ref_desc describe(int number);
      hd_ref_pkt  pkt = endpoints(number);
      hd_ref_desc desc = new();
      desc.is_tcp = is_tcp(number);
      desc.key_value.ip_version = 8'd4;
      desc.key_value.addr_low = pkt.src;
      desc.key_value.addr_high = pkt.dst;
      desc.key_value.port_low = pkt.sport;
      desc.key_value.port_high = pkt.dport;
      desc.key_value.protocol = pkt.proto;
      desc.key_value.outer_vlan = '0;
      desc.key_value.inner_vlan = '0;
      for (int i = 0; i < KEY_BYTES; i++) desc.key.push_back(desc.key_value[KEY_W-1-8*i-:8]);
      desc.key_text = key_to_text(desc.key);
      desc.flow_id = ref_crc32(desc.key);
      desc.toeplitz = ref_toeplitz(desc.key, cfg.secret);
      desc.bucket1 = int'(desc.flow_id & ((32'd1 << cfg.table_bucket_bits) - 1));
      desc.bucket2 = int'(desc.toeplitz & ((32'd1 << cfg.table_bucket_bits) - 1));
      desc.fp = (desc.toeplitz[31:28] == 0) ? 4'd8 : desc.toeplitz[31:28];
      return desc;
    endfunction

    function hd_verdict_e verdict_of(int number);
      bit [31:0] pick = ref_mix32(number, 7);
      if (drop_every > 0 && pick % 32'(drop_every) == 0) return VERDICT_DROP;
      if (mirror_every > 0 && (pick >> 8) % 32'(mirror_every) == 0) return VERDICT_MIRROR;
      return VERDICT_FORWARD;
    endfunction

    // The stored context of flow n, as if it had carried some traffic
    function hd_ref_flow context_of(int number, hd_ref_desc desc = null);
      hd_ref_flow flow;
      if (desc == null) desc = describe(number);
      flow = new(desc);
      flow.preloaded   = 1'b1;
      flow.ctx         = 1'b1;
      flow.record      = 1'b1;
      flow.established = 1'b1;
      flow.verdict     = verdict_of(number);
      flow.created     = 1000 + longint'(number % 977);
      flow.last_time   = flow.created + 20_000;
      flow.load        = load;
      flow.initiator   = 0;
      for (int d = 0; d < 2; d++) begin
        hd_ref_dir side = flow.dirs[d];
        side.packets = 32'(1 + (number + d) % 5);
        side.bytes   = 40'(side.packets * (is_tcp(number) ? 6 : 18));
        if (is_tcp(number)) begin
          side.isn         = ref_mix32(number, 2 + d);
          side.next_seq    = side.isn + 1 + 32'(side.bytes);
          side.isn_valid   = 1'b1;
          side.tcp_flags   = 8'h1A;
          side.window_edge = side.next_seq + 32'hFFFF;
          side.window      = 16'hFFFF;
        end else begin
          side.isn      = 32'hFFFF_FFFF;
          side.next_seq = 32'(side.bytes);
        end
      end
      flow.state = is_tcp(number) ? FLOW_ESTABLISHED : FLOW_UDP;
      return flow;
    endfunction

    // First free slot of the four candidates; -1 when all are taken
    function int place(int number, hd_ref_desc desc);
      int candidates[4] = '{
          2 * desc.bucket1,
          2 * desc.bucket1 + 1,
          2 * desc.bucket2,
          2 * desc.bucket2 + 1
      };
      slot_of[number] = -1;
      foreach (candidates[c]) begin
        int slot = candidates[c];
        if (!slot_used[slot/8][slot%8]) begin
          slot_used[slot/8][slot%8] = 1'b1;
          slot_of[number] = slot;
          placed.push_back(number);
          return slot;
        end
      end
      unplaced++;
      return -1;
    endfunction
  endclass

  // A flow whose context the block has lost: its next frame starts afresh
  function automatic void ref_forget(hd_ref_model model, string key_text);
    hd_ref_flow flow;
    if (!model.flows.exists(key_text)) return;
    flow = model.flows[key_text];
    flow.ctx = 1'b0;
    flow.record = 1'b0;
    flow.established = 1'b0;
    flow.preloaded = 1'b0;
    flow.state = FLOW_NEW;
    flow.verdict = VERDICT_FORWARD;
    flow.dirs[0] = new();
    flow.dirs[1] = new();
  endfunction

  // ---------------------------------------------------------------------------
  // Half-open table
  // ---------------------------------------------------------------------------

  // Ways are kept oldest first. An entry keeps its age when its state
  // changes. A full set gives up its oldest SYN_SENT entry, and only a set of
  // SYN_RCVD entries its oldest one.
  class hd_ref_half_open;
    string keys    [HALF_OPEN_SETS][$];
    bit    answered[HALF_OPEN_SETS][$];
    int    writes  [HALF_OPEN_SETS];
    int    replaced;

    static function int set_of(bit [31:0] flow_id);
      return int'(flow_id[12:0]);
    endfunction

    function int find(int set, string key);
      foreach (keys[set][i]) if (keys[set][i] == key) return i;
      return -1;
    endfunction

    // Returns the key of the replaced entry, or an empty string
    function string write(int set, string key, bit syn_rcvd);
      int way = find(set, key);
      string victim = "";
      writes[set]++;
      if (way >= 0) begin
        answered[set][way] = syn_rcvd;
        return "";
      end
      if (keys[set].size() == HALF_OPEN_WAYS) begin
        int oldest = 0;
        foreach (answered[set][i]) begin
          if (!answered[set][i]) begin
            oldest = i;
            break;
          end
        end
        victim = keys[set][oldest];
        keys[set].delete(oldest);
        answered[set].delete(oldest);
        replaced++;
      end
      keys[set].push_back(key);
      answered[set].push_back(syn_rcvd);
      return victim;
    endfunction

    function void remove(int set, string key);
      int way = find(set, key);
      if (way < 0) return;
      keys[set].delete(way);
      answered[set].delete(way);
    endfunction
  endclass

  // Runs one accepted frame through the model and the half-open table, and
  // forgets every flow whose entry is replaced. A flow is in the table while
  // its context is SYN_SENT or SYN_RCVD, which holds because a context is
  // written back soon after its frame.
  function automatic hd_ref_expect ref_process_half_open(hd_ref_model model,
                                                         hd_ref_half_open table_model,
                                                         hd_frame frame, ref string lost[$]);
    hd_ref_expect expect_frame = model.process(frame);
    hd_ref_desc desc = ref_parse(frame.data, model.cfg);
    hd_ref_flow flow;
    int set;
    if (!model.cfg.enable || desc.err != ERR_NONE || !desc.is_tcp) return expect_frame;
    if (!model.flows.exists(desc.key_text)) return expect_frame;
    flow = model.flows[desc.key_text];
    set = hd_ref_half_open::set_of(desc.flow_id);
    if (flow.ctx && flow.state inside {FLOW_SYN_SENT, FLOW_SYN_RCVD}) begin
      string victim = table_model.write(set, desc.key_text, flow.state == FLOW_SYN_RCVD);
      if (victim != "") begin
        ref_forget(model, victim);
        lost.push_back(victim);
      end
    end else begin
      table_model.remove(set, desc.key_text);
    end
    return expect_frame;
  endfunction

  // ---------------------------------------------------------------------------
  // Keys aimed at a half-open set
  // ---------------------------------------------------------------------------

  // Key bytes of an IPv4 flow whose source is the low endpoint
  function automatic bytes_t ref_low_key(bit [31:0] src, bit [31:0] dst, bit [15:0] sport,
                                         bit [15:0] dport, bit [7:0] proto);
    hd_key_t value = '0;
    bytes_t key;
    value.ip_version = 8'd4;
    value.addr_low = 128'(src);
    value.addr_high = 128'(dst);
    value.port_low = sport;
    value.port_high = dport;
    value.protocol = proto;
    for (int i = 0; i < KEY_BYTES; i++) key.push_back(value[KEY_W-1-8*i-:8]);
    return key;
  endfunction

  // The CRC of keys of one length is affine in their bits, so the low port's
  // share of the set index (flow ID bits [12:0]) is a linear map of the port.
  // A table of that map gives, for any key, the low port that moves it into a
  // chosen set.
  class hd_ref_set_aim;
    int port_for[HALF_OPEN_SETS];

    function new();
      bytes_t zero = ref_low_key(0, 0, 0, 0, 0);
      bit [31:0] base = ref_crc32(zero);
      bit [12:0] basis[16];
      foreach (port_for[v]) port_for[v] = -1;
      for (int b = 0; b < 16; b++) begin
        bytes_t key = zero;
        bit [31:0] crc;
        key[33] = (b >= 8) ? 8'(1 << (b - 8)) : 8'd0;
        key[34] = (b < 8) ? 8'(1 << b) : 8'd0;
        crc = ref_crc32(key) ^ base;
        basis[b] = crc[12:0];
      end
      for (int port = 0; port < 65536; port++) begin
        bit [12:0] share = '0;
        for (int b = 0; b < 16; b++) if (port[b]) share ^= basis[b];
        if (port_for[share] < 0) port_for[share] = port;
      end
    endfunction

    // Low port that puts the flow of src, dst and dport into set
    function int port(bit [31:0] src, bit [31:0] dst, bit [15:0] dport, bit [7:0] proto, int set);
      bit [31:0] crc = ref_crc32(ref_low_key(src, dst, 0, dport, proto));
      return port_for[13'(crc[12:0] ^ 13'(set))];
    endfunction
  endclass

endpackage
