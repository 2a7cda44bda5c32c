// =============================================================================
// hd_parse_header.sv: header walk, checks, key and hashes of a frame
// =============================================================================

// The first four beats of a frame are gathered, and the header stages start
// at the fourth beat or at the last, whichever comes first. A new frame can
// start every cycle. The result register loads HEADER_LATENCY cycles after
// the launching beat and holds until the next frame's result, which is never
// sooner than one cycle after the frame's own end reaches the same point.
//
// Every header is checked against a limit before its bytes are used: the
// frame length when the frame ends inside the window, else the last byte of
// the window. A header that ends past the limit stops the walk, and its end
// is passed on so that truncated and long headers can be told apart once the
// frame length is known.
module hd_parse_header
  import hd_pkg::*;
  import hd_parse_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic          [  FIELD_MASK_W-1:0] field_mask,
    input  logic          [TOEPLITZ_KEY_W-1:0] toeplitz_key,
    input  logic          [               7:0] min_ttl,
    input  logic                               beat_valid,
    input  parse_beat_t                        beat,
    output logic                               result_valid,
    output parse_header_t                      result
);

  typedef logic [MAX_HEADER_BYTES-1:0][7:0] header_t;
  typedef logic [BEAT_BYTES-1:0][7:0] window_t;

  localparam int HEADER_TREE_WORDS = MAX_HEADER_BYTES / 2;
  localparam int IP_TREE_WORDS = 32;
  localparam int PSEUDO_TREE_WORDS = 32;
  localparam int IPV4_HEADER_WORDS = 30;
  localparam int LATE_STAGES = 5;
  localparam int HASH_STAGES = 3;
  localparam int SUM_STAGES = 3;
  localparam int LOAD_STAGE = 10;

  localparam logic [7:0] LIMIT_MAX = 8'(HEADER_END_MAX);

  function automatic logic [127:0] address_of(logic [15:0][7:0] bytes);
    logic [127:0] value;
    for (int index = 0; index < 16; index++) begin
      value[127-8*index-:8] = bytes[index];
    end
    return value;
  endfunction

  function automatic logic [31:0] word_of(logic [3:0][7:0] bytes);
    return {bytes[0], bytes[1], bytes[2], bytes[3]};
  endfunction

  // ---------------------------------------------------------------------------
  // Capture and launch
  // ---------------------------------------------------------------------------

  logic    [HEADER_BEATS-2:0][DATA_W-1:0] capture;
  logic                                   launch;
  logic    [       LEN_W-1:0]             launch_len;
  header_t                                h0_header;
  logic    [             7:0]             h0_limit;
  logic    [  LOAD_STAGE+1:0]             valid_line;

  assign launch = beat_valid &&
      ((beat.index == BEAT_INDEX_W'(HEADER_BEATS - 1)) ||
       (beat.last && (beat.index < BEAT_INDEX_W'(HEADER_BEATS - 1))));
  assign launch_len = beat_end(beat.index, beat.bytes);

  always_ff @(posedge clk) begin
    if (beat_valid && (beat.index < BEAT_INDEX_W'(HEADER_BEATS - 1))) begin
      capture[beat.index[1:0]] <= beat.data;
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      for (int index = 0; index < HEADER_BEATS - 1; index++) begin
        h0_header[BEAT_BYTES*index+:BEAT_BYTES] <=
            (beat.index == BEAT_INDEX_W'(index)) ? beat.data : capture[index];
      end
      h0_header[BEAT_BYTES*(HEADER_BEATS-1)+:BEAT_BYTES] <= beat.data;
      h0_limit <= (!beat.last || (launch_len > LEN_W'(LIMIT_MAX))) ? LIMIT_MAX : launch_len[7:0];
    end
  end

  // Valid for each stage; index 0 is the launch register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_line <= '0;
    end else begin
      valid_line <= {valid_line[LOAD_STAGE:0], launch};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: Ethernet and tags
  // ---------------------------------------------------------------------------

  logic    [15:0] type_outer;
  logic    [15:0] type_inner;
  logic    [15:0] type_last;
  logic           tagged_outer;
  logic           tagged_inner;
  logic    [15:0] ethertype;

  header_t        r1_header;
  logic    [ 7:0] r1_limit;
  logic    [ 1:0] r1_tags;
  logic    [11:0] r1_outer_vlan;
  logic    [11:0] r1_inner_vlan;
  logic           r1_type_ipv4;
  logic           r1_type_ipv6;
  window_t        r1_ip;

  assign type_outer   = {h0_header[12], h0_header[13]};
  assign type_inner   = {h0_header[16], h0_header[17]};
  assign type_last    = {h0_header[20], h0_header[21]};
  assign tagged_outer = is_tpid(type_outer);
  assign tagged_inner = tagged_outer && is_tpid(type_inner);
  assign ethertype    = tagged_inner ? type_last : (tagged_outer ? type_inner : type_outer);

  always_ff @(posedge clk) begin
    r1_header <= h0_header;
    r1_limit <= h0_limit;
    r1_tags <= 2'(tagged_outer) + 2'(tagged_inner);
    r1_outer_vlan <= tagged_outer ? {h0_header[14][3:0], h0_header[15]} : 12'h0;
    r1_inner_vlan <= tagged_inner ? {h0_header[18][3:0], h0_header[19]} : 12'h0;
    r1_type_ipv4 <= ethertype == ETHERTYPE_IPV4;
    r1_type_ipv6 <= ethertype == ETHERTYPE_IPV6;
    r1_ip         <= tagged_inner ? h0_header[22+:BEAT_BYTES] :
        (tagged_outer ? h0_header[18+:BEAT_BYTES] : h0_header[14+:BEAT_BYTES]);
  end

  // ---------------------------------------------------------------------------
  // Stage 2: IP header and first extension header
  // ---------------------------------------------------------------------------

  logic    [                         7:0]       l3_offset;
  logic    [                         3:0]       ihl;
  logic                                         ipv4;
  logic                                         ipv6;
  logic    [                  WALK_W-1:0]       ipv4_end;
  logic    [                  WALK_W-1:0]       ipv6_end;
  logic    [                  WALK_W-1:0]       first_fixed_end;
  logic    [                  WALK_W-1:0]       first_end;
  logic    [                         7:0]       first_next;
  logic    [                         5:0]       first_address;
  logic    [                         7:0]       ipv6_next;
  logic                                         walk2_stop;
  logic    [                  WALK_W-1:0]       walk2_stop_end;
  logic    [                  WALK_W-1:0]       walk2_cursor;
  logic    [                         7:0]       walk2_next;
  logic                                         walk2_open;
  logic                                         walk2_fragment;
  logic                                         walk2_route;

  header_t                                      r2_header;
  logic    [                         7:0]       r2_limit;
  logic    [                        11:0]       r2_outer_vlan;
  logic    [                        11:0]       r2_inner_vlan;
  logic                                         r2_ipv4;
  logic                                         r2_ipv6;
  logic                                         r2_ihl_short;
  logic    [                IP_END_W-1:0]       r2_ip_end;
  logic    [                         7:0]       r2_ttl;
  logic    [                       127:0]       r2_source;
  logic    [                       127:0]       r2_destination;
  logic                                         r2_stop;
  logic    [                  WALK_W-1:0]       r2_stop_end;
  logic    [                  WALK_W-1:0]       r2_cursor;
  logic    [                         7:0]       r2_next;
  logic                                         r2_open;
  logic                                         r2_fragment;
  logic                                         r2_route;
  logic    [                         5:0]       r2_route_word;

  logic    [           IP_TREE_WORDS-1:0][15:0] ip_words;
  logic    [16+$clog2(IP_TREE_WORDS)-1:0]       ip_sum;

  assign l3_offset       = 8'd14 + {4'h0, r1_tags, 2'b00};
  assign ihl             = r1_ip[0][3:0];
  assign ipv4            = r1_type_ipv4 && (r1_ip[0][7:4] == 4'd4);
  assign ipv6            = r1_type_ipv6 && (r1_ip[0][7:4] == 4'd6);
  assign ipv4_end        = WALK_W'(l3_offset) + WALK_W'({ihl, 2'b00});
  assign ipv6_end        = WALK_W'(l3_offset) + WALK_W'(40);
  assign first_fixed_end = ipv6_end + WALK_W'(8);
  assign first_end       = ipv6_end + WALK_W'({r1_ip[41], 3'b000}) + WALK_W'(8);
  assign first_next      = r1_ip[40];
  assign first_address   = 6'((ipv6_end + WALK_W'({r1_ip[41], 3'b000}) - WALK_W'(8)) >> 2);
  assign ipv6_next       = r1_ip[6];

  // First walk step
  always_comb begin
    walk2_stop     = 1'b0;
    walk2_stop_end = '0;
    walk2_open     = 1'b0;
    walk2_fragment = 1'b0;
    walk2_route    = 1'b0;
    walk2_cursor   = ipv6_end;
    walk2_next     = ipv6_next;
    if (ipv6) begin
      if (ipv6_end > WALK_W'(r1_limit)) begin
        walk2_stop     = 1'b1;
        walk2_stop_end = ipv6_end;
      end else if (is_ext(ipv6_next) || (ipv6_next == PROTO_FRAGMENT)) begin
        if (first_fixed_end > WALK_W'(r1_limit)) begin
          walk2_stop     = 1'b1;
          walk2_stop_end = first_fixed_end;
        end else if (ipv6_next == PROTO_FRAGMENT) begin
          walk2_fragment = 1'b1;
          walk2_cursor   = first_fixed_end;
        end else if (first_end > WALK_W'(r1_limit)) begin
          walk2_stop     = 1'b1;
          walk2_stop_end = first_end;
        end else begin
          walk2_cursor = first_end;
          walk2_next   = first_next;
          walk2_open   = 1'b1;
          walk2_route  = (ipv6_next == PROTO_ROUTING) && (r1_ip[43] != 8'h0) && (r1_ip[41] >= 8'd2);
        end
      end
    end else begin
      walk2_cursor   = ipv4_end;
      walk2_next     = r1_ip[9];
      walk2_fragment = r1_ip[6][5] || ({r1_ip[6][4:0], r1_ip[7]} != 13'h0);
      if ((ihl >= 4'd5) && (ipv4_end > WALK_W'(r1_limit))) begin
        walk2_stop     = 1'b1;
        walk2_stop_end = ipv4_end;
      end
    end
  end

  always_ff @(posedge clk) begin
    r2_header <= r1_header;
    r2_limit <= r1_limit;
    r2_outer_vlan <= r1_outer_vlan;
    r2_inner_vlan <= r1_inner_vlan;
    r2_ipv4 <= ipv4;
    r2_ipv6 <= ipv6;
    r2_ihl_short <= ipv4 && (ihl < 4'd5);
    r2_ip_end      <= ipv6 ? IP_END_W'(l3_offset) + IP_END_W'(40) + IP_END_W'({r1_ip[4], r1_ip[5]}) :
        IP_END_W'(l3_offset) + IP_END_W'({r1_ip[2], r1_ip[3]});
    r2_ttl <= ipv6 ? r1_ip[7] : r1_ip[8];
    r2_source <= ipv6 ? address_of(r1_ip[8+:16]) : {96'h0, word_of(r1_ip[12+:4])};
    r2_destination <= ipv6 ? address_of(r1_ip[24+:16]) : {96'h0, word_of(r1_ip[16+:4])};
    r2_stop <= walk2_stop;
    r2_stop_end <= walk2_stop_end;
    r2_cursor <= walk2_cursor;
    r2_next <= walk2_next;
    r2_open <= walk2_open;
    r2_fragment <= walk2_fragment;
    r2_route <= walk2_route;
    r2_route_word <= first_address;
  end

  // IPv4 header checksum words, up to IHL
  always_comb begin
    ip_words = '0;
    for (int index = 0; index < IPV4_HEADER_WORDS; index++) begin
      if (5'(index) < {ihl, 1'b0}) begin
        ip_words[index] = {r1_ip[2*index], r1_ip[2*index+1]};
      end
    end
  end

  hd_parse_csum_tree #(
      .WORDS(IP_TREE_WORDS)
  ) u_ip_tree (
      .clk  (clk),
      .words(ip_words),
      .sum  (ip_sum)
  );

  // ---------------------------------------------------------------------------
  // Stage 3: second extension header
  // ---------------------------------------------------------------------------

  // Extension headers start 2 bytes past a multiple of 4, like every L4 header
  logic    [         5:0] second_word;
  logic    [         7:0] second_next;
  logic    [  WALK_W-1:0] second_fixed_end;
  logic    [  WALK_W-1:0] second_end;
  logic                   walk3_stop;
  logic    [  WALK_W-1:0] walk3_stop_end;
  logic    [  WALK_W-1:0] walk3_cursor;
  logic    [         7:0] walk3_next;
  logic                   walk3_fragment;
  logic                   walk3_ext_chain;
  logic    [         7:0] second_length;
  logic    [         7:0] second_left;
  logic    [         5:0] second_address;
  logic                   walk3_route;
  logic    [         5:0] walk3_route_word;

  header_t                r3_header;
  logic    [         7:0] r3_limit;
  logic    [        11:0] r3_outer_vlan;
  logic    [        11:0] r3_inner_vlan;
  logic                   r3_ipv4;
  logic                   r3_ipv6;
  logic                   r3_ihl_short;
  logic    [IP_END_W-1:0] r3_ip_end;
  logic    [         7:0] r3_ttl;
  logic    [       127:0] r3_source;
  logic    [       127:0] r3_destination;
  logic                   r3_stop;
  logic    [  WALK_W-1:0] r3_stop_end;
  logic    [  WALK_W-1:0] r3_cursor;
  logic    [         7:0] r3_next;
  logic                   r3_fragment;
  logic                   r3_ext_chain;
  logic                   r3_l4_parse;
  logic                   r3_route;
  logic    [         5:0] r3_route_word;

  assign second_word = r2_cursor[7:2];
  assign second_next = r2_header[{second_word, 2'b10}];
  assign second_fixed_end = r2_cursor + WALK_W'(8);
  assign second_end = r2_cursor + WALK_W'({r2_header[{second_word, 2'b11}], 3'b000}) + WALK_W'(8);
  assign second_length = r2_header[{second_word, 2'b11}];
  assign second_left = r2_header[{second_word + 6'd1, 2'b01}];
  assign second_address = 6'((r2_cursor + WALK_W'({second_length, 3'b000}) - WALK_W'(8)) >> 2);

  always_comb begin
    walk3_stop      = r2_stop;
    walk3_stop_end  = r2_stop_end;
    walk3_cursor    = r2_cursor;
    walk3_next      = r2_next;
    walk3_fragment  = r2_fragment;
    walk3_ext_chain = 1'b0;
    walk3_route      = r2_route;
    walk3_route_word = r2_route_word;
    if (r2_open && (is_ext(r2_next) || (r2_next == PROTO_FRAGMENT))) begin
      if (second_fixed_end > WALK_W'(r2_limit)) begin
        walk3_stop     = 1'b1;
        walk3_stop_end = second_fixed_end;
      end else if (r2_next == PROTO_FRAGMENT) begin
        walk3_fragment = 1'b1;
        walk3_cursor   = second_fixed_end;
      end else if (second_end > WALK_W'(r2_limit)) begin
        walk3_stop     = 1'b1;
        walk3_stop_end = second_end;
      end else begin
        walk3_cursor    = second_end;
        walk3_next      = second_next;
        walk3_ext_chain = is_ext(second_next) || (second_next == PROTO_FRAGMENT);
        if ((r2_next == PROTO_ROUTING) && (second_left != 8'h0) && (second_length >= 8'd2)) begin
          walk3_route      = 1'b1;
          walk3_route_word = second_address;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    r3_header <= r2_header;
    r3_limit <= r2_limit;
    r3_outer_vlan <= r2_outer_vlan;
    r3_inner_vlan <= r2_inner_vlan;
    r3_ipv4 <= r2_ipv4;
    r3_ipv6 <= r2_ipv6;
    r3_ihl_short <= r2_ihl_short;
    r3_ip_end <= r2_ip_end;
    r3_ttl <= r2_ttl;
    r3_source <= r2_source;
    r3_destination <= r2_destination;
    r3_stop <= walk3_stop;
    r3_stop_end <= walk3_stop_end;
    r3_cursor <= walk3_cursor;
    r3_next <= walk3_next;
    r3_fragment <= walk3_fragment;
    r3_ext_chain <= walk3_ext_chain;
    r3_route <= walk3_route;
    r3_route_word <= walk3_route_word;
    r3_l4_parse    <= (r2_ipv4 ? !r2_ihl_short : r2_ipv6) && !walk3_stop && !walk3_ext_chain &&
        !walk3_fragment && ((walk3_next == PROTO_TCP) || (walk3_next == PROTO_UDP));
  end

  // ---------------------------------------------------------------------------
  // Stage 4: L4 header
  // ---------------------------------------------------------------------------

  localparam int L4_WINDOW_BYTES = 60;

  logic        [MAX_HEADER_BYTES+L4_WINDOW_BYTES-1:0][ 7:0] padded_header;
  logic        [                                 7:0]       l4_offset;
  logic                                                     tcp;
  // The TCP checksum and urgent pointer are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [                 L4_WINDOW_BYTES-1:0][ 7:0] l4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [                                 3:0]       data_offset;
  logic        [                          WALK_W-1:0]       l4_fixed_end;
  logic        [                          WALK_W-1:0]       tcp_end;
  logic                                                     walk4_stop;
  logic        [                          WALK_W-1:0]       walk4_stop_end;
  logic        [                          WALK_W-1:0]       walk4_end;
  logic                                                     walk4_l4_ok;
  logic                                                     walk4_offset_short;
  logic        [                                 5:0]       route_word;

  logic        [                                11:0]       r4_outer_vlan;
  logic        [                                11:0]       r4_inner_vlan;
  logic                                                     r4_ipv4;
  logic                                                     r4_ipv6;
  logic                                                     r4_ihl_short;
  logic        [                        IP_END_W-1:0]       r4_ip_end;
  logic        [                                 7:0]       r4_ttl;
  logic        [                               127:0]       r4_source;
  logic        [                               127:0]       r4_destination;
  logic        [                               127:0]       r4_final_destination;
  logic                                                     r4_stop;
  logic        [                          WALK_W-1:0]       r4_stop_end;
  logic        [                          WALK_W-1:0]       r4_end;
  logic        [                                 7:0]       r4_next;
  logic                                                     r4_fragment;
  logic                                                     r4_ext_chain;
  logic                                                     r4_l4_ok;
  logic                                                     r4_offset_short;
  logic                                                     r4_tcp;
  logic        [                        IP_END_W-1:0]       r4_l4_length;
  logic        [                                15:0]       r4_source_port;
  logic        [                                15:0]       r4_destination_port;
  logic        [                                15:0]       r4_udp_length;
  logic        [                                15:0]       r4_udp_checksum;
  hd_tcp_hdr_t                                              r4_tcp_header;
  logic        [                    OPTION_BYTES-1:0][ 7:0] r4_options;
  logic        [                                 5:0]       r4_option_length;

  logic        [               HEADER_TREE_WORDS-1:0][15:0] header_words;
  logic        [    16+$clog2(HEADER_TREE_WORDS)-1:0]       header_sum;

  assign l4_offset     = r3_cursor[7:0];
  assign tcp           = r3_next == PROTO_TCP;
  assign padded_header = {{L4_WINDOW_BYTES{8'h0}}, r3_header};
  assign l4            = padded_header[{l4_offset[7:2], 2'b10}+:L4_WINDOW_BYTES];
  assign data_offset   = l4[12][7:4];
  assign l4_fixed_end  = r3_cursor + (tcp ? WALK_W'(20) : WALK_W'(8));
  assign tcp_end       = r3_cursor + WALK_W'({data_offset, 2'b00});

  // The last address of a routing header with segments left starts 16
  // bytes before the header's end, and the walk keeps its word
  assign route_word    = r3_route_word;

  always_comb begin
    walk4_stop         = r3_stop;
    walk4_stop_end     = r3_stop_end;
    walk4_end          = r3_cursor;
    walk4_l4_ok        = 1'b0;
    walk4_offset_short = 1'b0;
    if (r3_l4_parse) begin
      if (l4_fixed_end > WALK_W'(r3_limit)) begin
        walk4_stop     = 1'b1;
        walk4_stop_end = l4_fixed_end;
      end else if (tcp && (data_offset < 4'd5)) begin
        walk4_offset_short = 1'b1;
      end else if (tcp && (tcp_end > WALK_W'(r3_limit))) begin
        walk4_stop     = 1'b1;
        walk4_stop_end = tcp_end;
      end else begin
        walk4_l4_ok = 1'b1;
        walk4_end   = tcp ? tcp_end : l4_fixed_end;
      end
    end
  end

  always_ff @(posedge clk) begin
    r4_outer_vlan <= r3_outer_vlan;
    r4_inner_vlan <= r3_inner_vlan;
    r4_ipv4 <= r3_ipv4;
    r4_ipv6 <= r3_ipv6;
    r4_ihl_short <= r3_ihl_short;
    r4_ip_end <= r3_ip_end;
    r4_ttl <= r3_ttl;
    r4_source <= r3_source;
    r4_destination <= r3_destination;
    r4_final_destination <= r3_route ? address_of(padded_header[{route_word, 2'b10}+:16]) :
        r3_destination;
    r4_stop <= walk4_stop;
    r4_stop_end <= walk4_stop_end;
    r4_end <= walk4_end;
    r4_next <= r3_next;
    r4_fragment <= r3_fragment;
    r4_ext_chain <= r3_ext_chain;
    r4_l4_ok <= walk4_l4_ok;
    r4_offset_short <= walk4_offset_short;
    r4_tcp <= tcp;
    r4_l4_length <= r3_ip_end - IP_END_W'(l4_offset);
    r4_source_port <= {l4[0], l4[1]};
    r4_destination_port <= {l4[2], l4[3]};
    r4_udp_length <= {l4[4], l4[5]};
    r4_udp_checksum <= {l4[6], l4[7]};
    r4_tcp_header.seq <= word_of(l4[4+:4]);
    r4_tcp_header.ack <= word_of(l4[8+:4]);
    r4_tcp_header.flags <= l4[13];
    r4_tcp_header.window <= {l4[14], l4[15]};
    r4_tcp_header.wscale_valid <= 1'b0;
    r4_tcp_header.wscale <= '0;
    r4_tcp_header.ts_valid <= 1'b0;
    r4_tcp_header.ts_value <= '0;
    r4_tcp_header.ts_echo <= '0;
    r4_options <= l4[20+:OPTION_BYTES];
    r4_option_length <= (tcp && (data_offset >= 4'd5)) ? {data_offset, 2'b00} - 6'd20 : 6'd0;
  end

  // L4 checksum bytes inside the window: from the L4 header to the IP end
  always_comb begin
    logic [MAX_HEADER_BYTES-1:0] keep;
    for (int index = 0; index < MAX_HEADER_BYTES; index++) begin
      keep[index] = (8'(index) >= l4_offset) && (IP_END_W'(index) < r3_ip_end);
    end
    for (int index = 0; index < HEADER_TREE_WORDS; index++) begin
      header_words[index] = {
        keep[2*index] ? r3_header[2*index] : 8'h0, keep[2*index+1] ? r3_header[2*index+1] : 8'h0
      };
    end
  end

  hd_parse_csum_tree #(
      .WORDS(HEADER_TREE_WORDS)
  ) u_header_tree (
      .clk  (clk),
      .words(header_words),
      .sum  (header_sum)
  );

  // ---------------------------------------------------------------------------
  // Stage 5: checks, key, pseudo-header and options
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                walk_stop;
    logic [WALK_W-1:0]   stop_end;
    parse_flags_t        flags;
    logic                is_ipv6;
    logic                is_tcp;
    hd_tcp_hdr_t         tcp;
    logic [7:0]          ttl;
    logic [7:0]          payload_offset;
    logic [LEN_W-1:0]    payload_len;
    logic [IP_END_W-1:0] ip_end;
    logic                l4_check;
  } late_t;

  typedef struct packed {
    late_t   fields;
    hd_key_t key;
    logic    dir;
  } late_key_t;

  late_t                                            r5_late;
  logic                                             r5_ipv4;
  hd_key_t                                          key;
  logic                                             dir;
  logic                                             land;
  logic    [           PSEUDO_TREE_WORDS-1:0][15:0] pseudo_words;
  logic    [16+$clog2(PSEUDO_TREE_WORDS)-1:0]       pseudo_sum;
  logic    [                            16:0]       ip_folded;
  logic    [                            16:0]       ip_folded_q;
  logic                                             wscale_valid;
  logic    [                             3:0]       wscale;
  logic                                             timestamp_valid;
  logic    [                            31:0]       timestamp_value;
  logic    [                            31:0]       timestamp_echo;

  always_ff @(posedge clk) begin
    r5_ipv4 <= r4_ipv4;
    r5_late.walk_stop <= r4_stop;
    r5_late.stop_end <= r4_stop_end;
    r5_late.flags.non_ip <= !(r4_ipv4 || r4_ipv6);
    r5_late.flags.ext_chain <= r4_ext_chain;
    r5_late.flags.length <= r4_ihl_short || r4_offset_short ||
        (IP_END_W'(r4_end) > r4_ip_end) ||
        (r4_l4_ok && !r4_tcp && (IP_END_W'(r4_udp_length) != r4_l4_length));
    r5_late.flags.ip_csum <= 1'b0;
    r5_late.flags.fragment <= r4_fragment;
    r5_late.flags.non_flow <= (r4_next != PROTO_TCP) && (r4_next != PROTO_UDP);
    r5_late.flags.l4_zero <= r4_l4_ok && !r4_tcp && r4_ipv6 && (r4_udp_checksum == 16'h0);
    r5_late.flags.land <= 1'b0;
    r5_late.flags.ttl <= r4_ttl < min_ttl;
    r5_late.is_ipv6 <= r4_ipv6;
    r5_late.is_tcp <= r4_tcp;
    r5_late.tcp <= r4_tcp_header;
    r5_late.ttl <= r4_ttl;
    r5_late.payload_offset <= r4_end[7:0];
    r5_late.payload_len <= LEN_W'(r4_ip_end - IP_END_W'(r4_end));
    r5_late.ip_end <= r4_ip_end;
    r5_late.l4_check <= r4_l4_ok && (r4_tcp || r4_ipv6 || (r4_udp_checksum != 16'h0));
  end

  // The IPv4 checksum sum is ready one stage after the header fields
  assign ip_folded = fold17(32'(ip_sum));

  always_ff @(posedge clk) begin
    ip_folded_q <= ip_folded;
  end

  hd_parse_key u_key (
      .clk                (clk),
      .field_mask         (field_mask),
      .is_ipv6            (r4_ipv6),
      .source_address     (r4_source),
      .destination_address(r4_destination),
      .source_port        (r4_source_port),
      .destination_port   (r4_destination_port),
      .protocol           (r4_next),
      .outer_vlan         (r4_outer_vlan),
      .inner_vlan         (r4_inner_vlan),
      .key                (key),
      .dir                (dir),
      .land               (land)
  );

  // Pseudo-header: addresses, L4 length and protocol. The destination is
  // the final one (RFC 8200, section 8.1).
  always_comb begin
    pseudo_words = '0;
    for (int index = 0; index < 8; index++) begin
      pseudo_words[index]   = r4_source[127-16*index-:16];
      pseudo_words[8+index] = r4_final_destination[127-16*index-:16];
    end
    pseudo_words[16] = r4_l4_length[15:0];
    pseudo_words[17] = {8'h0, r4_next};
  end

  hd_parse_csum_tree #(
      .WORDS(PSEUDO_TREE_WORDS)
  ) u_pseudo_tree (
      .clk  (clk),
      .words(pseudo_words),
      .sum  (pseudo_sum)
  );

  hd_parse_tcp_options u_options (
      .clk            (clk),
      .options        (r4_options),
      .length         (r4_option_length),
      .wscale_valid   (wscale_valid),
      .wscale         (wscale),
      .timestamp_valid(timestamp_valid),
      .timestamp_value(timestamp_value),
      .timestamp_echo (timestamp_echo)
  );

  // ---------------------------------------------------------------------------
  // Stages 6 to 10: hashes, L4 sum and alignment
  // ---------------------------------------------------------------------------

  late_key_t [LATE_STAGES-1:0]                late_line;
  logic      [HASH_STAGES-1:0][FLOW_ID_W-1:0] crc_line;
  logic      [HASH_STAGES-1:0][         31:0] hash_line;
  logic      [ SUM_STAGES-1:0][         16:0] sum_line;
  logic      [  FLOW_ID_W-1:0]                crc;
  logic      [           31:0]                hash;

  // The IPv4 checksum and LAND findings join the fields here
  always_ff @(posedge clk) begin
    late_line[0].fields <= r5_late;
    late_line[0].fields.flags.ip_csum <= r5_ipv4 && !ones_zero(18'(ip_folded_q));
    late_line[0].fields.flags.land <= land;
    late_line[0].key <= key;
    late_line[0].dir <= dir;
    for (int stage = 1; stage < LATE_STAGES; stage++) begin
      late_line[stage] <= late_line[stage-1];
    end
  end

  hd_parse_crc32 u_crc32 (
      .clk(clk),
      .key(key),
      .crc(crc)
  );

  hd_parse_toeplitz u_toeplitz (
      .clk   (clk),
      .secret(toeplitz_key),
      .key   (key),
      .hash  (hash)
  );

  always_ff @(posedge clk) begin
    crc_line[0]  <= crc;
    hash_line[0] <= hash;
    for (int stage = 1; stage < HASH_STAGES; stage++) begin
      crc_line[stage]  <= crc_line[stage-1];
      hash_line[stage] <= hash_line[stage-1];
    end
  end

  // L4 sum over the window and the pseudo-header
  always_ff @(posedge clk) begin
    sum_line[0] <= fold17(32'(header_sum) + 32'(pseudo_sum));
    for (int stage = 1; stage < SUM_STAGES; stage++) begin
      sum_line[stage] <= sum_line[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------

  late_key_t late;

  assign late = late_line[LATE_STAGES-1];

  always_ff @(posedge clk) begin
    if (valid_line[LOAD_STAGE]) begin
      result.flags <= late.fields.flags;
      result.walk_stop <= late.fields.walk_stop;
      result.stop_end <= late.fields.stop_end;
      result.is_ipv6 <= late.fields.is_ipv6;
      result.is_tcp <= late.fields.is_tcp;
      result.dir <= late.dir;
      result.key <= late.key;
      result.flow_id <= crc_line[HASH_STAGES-1];
      result.bucket2 <= hash_line[HASH_STAGES-1][BUCKET_BITS-1:0];
      result.fp             <= (hash_line[HASH_STAGES-1][31:28] == 4'h0) ? 4'h8 :
          hash_line[HASH_STAGES-1][31:28];
      result.tcp <= late.fields.tcp;
      result.tcp.wscale_valid <= wscale_valid;
      result.tcp.wscale <= wscale;
      result.tcp.ts_valid <= timestamp_valid;
      result.tcp.ts_value <= timestamp_value;
      result.tcp.ts_echo <= timestamp_echo;
      result.ttl <= late.fields.ttl;
      result.payload_offset <= late.fields.payload_offset;
      result.payload_len <= late.fields.payload_len;
      result.ip_end <= late.fields.ip_end;
      result.l4_check <= late.fields.l4_check;
      result.l4_sum <= sum_line[SUM_STAGES-1];
    end
  end

  assign result_valid = valid_line[LOAD_STAGE+1];

endmodule
