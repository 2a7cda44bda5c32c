// =============================================================================
// hd_ref_traffic.svh: random flows, pattern files and frame sizes
// =============================================================================

// Pattern list file: "P <hex> <action>" per pattern, in pattern ID order
function automatic hd_ref_automaton ref_case_automaton(string path);
  hd_ref_automaton automaton = new();
  bytes_t unused[$];
  string lines[$];
  if (!read_case_file(path, unused, lines)) begin
    $display("ERROR: cannot read %s", path);
  end
  foreach (lines[i]) begin
    string hex_text;
    int action;
    bytes_t pattern;
    void'($sscanf(lines[i], "P %s %d", hex_text, action));
    for (int k = 0; k + 1 < hex_text.len(); k += 2) begin
      pattern.push_back(8'(hex_text.substr(k, k + 1).atohex()));
    end
    automaton.add(pattern, action);
  end
  automaton.build();
  return automaton;
endfunction

// Bytes 0x80 and up are in no test pattern, so they match nothing
function automatic bytes_t ref_filler(int length);
  bytes_t data;
  repeat (length) data.push_back(8'(8'h80 | 8'($urandom)));
  return data;
endfunction

// -----------------------------------------------------------------------------
// Random flows
// -----------------------------------------------------------------------------

typedef enum int {
  SIZE_MIN,
  SIZE_IMIX,
  SIZE_JUMBO,
  SIZE_MIXED
} hd_ref_size_e;

class hd_ref_flow_gen;
  hd_ref_pkt  udp;
  hd_ref_conn conn;
  bit         is_tcp;
  int         stage;
  int         data_left;
  bit         close;
  int         close_stage;

  // Payload bytes that give a frame of total bytes
  function int payload_for(int total);
    hd_ref_pkt pkt = is_tcp ? conn.client : udp;
    int header = 14 + 4 * pkt.tpid.size() + (pkt.ipv6 ? 40 : 20) + (is_tcp ? 20 : 8);
    return (total > header) ? total - header : 0;
  endfunction

  // Next frame of the flow, or an empty queue when it is finished
  function bytes_t next(int total, int pattern_pct, hd_ref_automaton automaton);
    bytes_t payload;
    bit reverse = ($urandom_range(1, 100) <= 30);
    payload = ref_filler(payload_for(total));
    if (automaton != null && payload.size() > 0 && $urandom_range(1, 100) <= pattern_pct) begin
      bytes_t literal = automaton.patterns[$urandom_range(0, automaton.patterns.size()-1)];
      int at = (payload.size() > literal.size()) ? $urandom_range(
          0, payload.size() - literal.size()
      ) : 0;
      foreach (literal[i]) if (at + i < payload.size()) payload[at+i] = literal[i];
    end
    if (!is_tcp) begin
      hd_ref_pkt pkt = reverse ? udp.reply() : udp.clone();
      if (data_left == 0) return '{};
      data_left--;
      pkt.payload = payload;
      return pkt.build();
    end
    stage++;
    case (stage)
      1: return conn.syn();
      2: return conn.syn_ack();
      3: return conn.ack(0);
      default: begin
        if (data_left > 0) begin
          data_left--;
          return conn.data(reverse, payload);
        end
        if (!close) return '{};
        close_stage++;
        case (close_stage)
          1: return conn.fin(0);
          2: return conn.fin(1);
          3: return conn.ack(0);
          default: return '{};
        endcase
      end
    endcase
  endfunction
endclass

class hd_ref_traffic;
  hd_ref_flow_gen  flows       [$];
  hd_ref_automaton automaton;
  hd_ref_size_e    size;
  int              pattern_pct;
  int              ipv6_pct;
  int              tcp_pct;
  int              vlan_pct;
  int              flow_base;

  function new(hd_ref_automaton patterns, int first_flow = 0);
    automaton   = patterns;
    flow_base   = first_flow;
    size        = SIZE_MIXED;
    pattern_pct = 20;
    ipv6_pct    = 30;
    tcp_pct     = 50;
    vlan_pct    = 20;
  endfunction

  function int frame_size();
    int pick = $urandom_range(0, 11);
    case (size)
      SIZE_MIN:   return 60;
      SIZE_JUMBO: return 9000;
      SIZE_IMIX:  return (pick < 7) ? 60 : (pick < 11) ? 576 : 1500;
      default:    return $urandom_range(60, 1514);
    endcase
  endfunction

  // Endpoints are unique per flow number
  function hd_ref_pkt endpoints(int number);
    hd_ref_pkt pkt = new();
    int unique_number = flow_base + number;
    pkt.ipv6 = ($urandom_range(1, 100) <= ipv6_pct);
    if (pkt.ipv6) begin
      pkt.src = {96'h2001_0DB8_0000_0000_0000_0001, 32'(unique_number)};
      pkt.dst = {96'h2001_0DB8_0000_0000_0000_0002, 32'($urandom)};
    end else begin
      pkt.src = 128'({8'd10, 24'(unique_number)});
      pkt.dst = 128'({8'd172, 8'd16, 16'($urandom)});
    end
    pkt.sport = 16'(1024 + (unique_number % 60000));
    pkt.dport = 16'($urandom_range(1, 1023));
    if ($urandom_range(1, 100) <= vlan_pct) begin
      pkt.tpid.push_back(16'h88A8);
      pkt.vid.push_back(12'($urandom_range(1, 4094)));
      if ($urandom_range(0, 1) != 0) begin
        pkt.tpid.push_back(16'h8100);
        pkt.vid.push_back(12'($urandom_range(1, 4094)));
      end
    end
    return pkt;
  endfunction

  function void add_flows(int count, int frames_each, bit close = 1'b0);
    for (int n = 0; n < count; n++) begin
      hd_ref_flow_gen flow = new();
      hd_ref_pkt pkt = endpoints(flows.size());
      flow.is_tcp = ($urandom_range(1, 100) <= tcp_pct);
      flow.data_left = frames_each;
      flow.close = close;
      if (flow.is_tcp) begin
        flow.conn = new(pkt, $urandom, $urandom);
      end else begin
        flow.udp = pkt;
      end
      flows.push_back(flow);
    end
  endfunction

  // Picks a random live flow; empty when every flow is finished
  function bytes_t next();
    while (flows.size() > 0) begin
      int pick = $urandom_range(0, flows.size() - 1);
      bytes_t frame = flows[pick].next(frame_size(), pattern_pct, automaton);
      if (frame.size() > 0) return frame;
      flows.delete(pick);
    end
    return '{};
  endfunction
endclass
