// =============================================================================
// hd_egress_strip.sv: TCP payload removal on the transmit path
// =============================================================================

// Every frame moves through one pipeline as a unit: an ordinary beat is a
// unit of its own, and a stripped frame is the unit of its header beats,
// while its payload beats are dropped. The TCP checksum is summed afresh over
// the pseudo-header and the TCP header, so no payload byte is needed, and
// the IPv4 checksum is updated for the new total length. All stages move
// together, so frames stay in order at one unit a cycle.
module hd_egress_strip
  import hd_pkg::*;
#(
    parameter int BEATS_W = 9
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 in_valid,
    output logic                 in_ready,
    input  logic [   DATA_W-1:0] in_data,
    input  logic [   KEEP_W-1:0] in_keep,
    input  logic                 in_last,
    input  logic [TX_USER_W-1:0] in_user,
    input  logic [    LEN_W-1:0] in_frame_len,
    input  logic                 in_strip,
    input  logic [  BEATS_W-1:0] in_index,
    input  logic                 in_ipv6,
    input  logic [          7:0] in_payload_offset,
    // The payload length is known from the offsets
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [    LEN_W-1:0] in_payload_len,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                 tx_tvalid,
    input  logic                 tx_tready,
    output logic [   DATA_W-1:0] tx_tdata,
    output logic [   KEEP_W-1:0] tx_tkeep,
    output logic                 tx_tlast,
    output logic [TX_USER_W-1:0] tx_tuser,
    output logic [    LEN_W-1:0] tx_frame_len
);

  localparam int HEADER_BEATS = MAX_HEADER_BYTES / BEAT_BYTES;
  localparam int HEADER_BYTES = MAX_HEADER_BYTES;
  localparam int HEADER_W = $clog2(HEADER_BEATS);
  localparam int BYTE_W = $clog2(BEAT_BYTES);
  localparam int WORDS = HEADER_BYTES / 2;
  localparam int QUADS = WORDS / 4;
  localparam int GROUPS = QUADS / 4;
  localparam int OFFSET_W = 12;

  localparam logic [15:0] ETHERTYPE_VLAN = 16'h8100;
  localparam logic [15:0] ETHERTYPE_QINQ = 16'h88A8;
  localparam logic [7:0] PROTO_HOP_BY_HOP = 8'd0;
  localparam logic [7:0] PROTO_ROUTING = 8'd43;
  localparam logic [7:0] PROTO_DEST_OPTIONS = 8'd60;

  function automatic logic is_vlan(logic [15:0] ethertype);
    return (ethertype == ETHERTYPE_VLAN) || (ethertype == ETHERTYPE_QINQ);
  endfunction

  function automatic logic is_ext(logic [7:0] value);
    return (value == PROTO_HOP_BY_HOP) || (value == PROTO_ROUTING) || (value == PROTO_DEST_OPTIONS);
  endfunction

  // One's complement folds
  function automatic logic [15:0] fold17(logic [16:0] value);
    return value[15:0] + 16'(value[16]);
  endfunction

  function automatic logic [15:0] fold20(logic [19:0] value);
    logic [16:0] once;
    once = 17'(value[15:0]) + 17'(value[19:16]);
    return fold17(once);
  endfunction

  // A unit: one ordinary beat, or the header beats of a stripped frame
  typedef struct packed {
    logic [HEADER_BYTES-1:0][7:0] bytes;
    logic [KEEP_W-1:0]            keep;
    logic                         last;
    logic [TX_USER_W-1:0]         user;
    logic [LEN_W-1:0]             frame_len;
    logic                         strip;
    logic                         ipv6;
    logic [7:0]                   offset;
    logic [HEADER_W-1:0]          out_last;
  } unit_t;

  // Header fields, filled in stage by stage
  typedef struct packed {
    logic [7:0]              l3;
    logic [3:0]              ihl;
    logic [15:0]             ip_length;
    logic [15:0]             ip_checksum;
    logic [7:0]              next_header;
    logic [7:0]              first_next;
    logic [7:0]              first_length;
    logic [OFFSET_W-1:0]     second_start;
    logic                    second_used;
    logic [7:0]              tcp_guess;
    logic [7:0]              tcp_start;
    logic [QUADS-1:0][17:0]  quad_sum;
    logic [GROUPS-1:0][19:0] group_sum;
    logic [1:0][21:0]        pair_sum;
    logic [23:0]             total;
    logic [17:0]             ip_total;
    logic [15:0]             new_ip_length;
    logic [15:0]             tcp_length;
    logic [15:0]             tcp_checksum;
    logic [15:0]             new_ip_checksum;
  } fields_t;

  localparam int STAGES = 9;

  logic                            advance;
  logic    [      STAGES-1:0]      stage_valid;
  unit_t   [      STAGES-1:0]      stage_unit;
  // Every stage carries all fields, and the later stages read only a few
  /* verilator lint_off UNUSEDSIGNAL */
  fields_t [      STAGES-2:0]      stage_fields;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Collection
  // ---------------------------------------------------------------------------

  logic                            collect_valid;
  unit_t                           collect;
  logic    [HEADER_BYTES-1:0][7:0] collect_bytes;
  logic                            discard;
  logic                            unit_done;
  logic                            take;
  logic    [    HEADER_W-1:0]      header_last;
  logic                            header_beat;

  // Header beats of a stripped frame: those up to its payload offset
  assign header_last = in_payload_offset <= 8'(BEAT_BYTES) ? '0 :
      HEADER_W'((in_payload_offset - 8'd1) >> BYTE_W);
  assign header_beat = in_index <= BEATS_W'(header_last);

  // A unit leaves collection when the pipeline moves; the beat that
  // completes it is taken in the same cycle
  assign unit_done = in_valid && !discard &&
      (!in_strip || (header_beat && BEATS_W'(header_last) == in_index));
  assign take = in_valid && (discard || (in_strip && header_beat && !unit_done) ||
      (unit_done && advance));
  assign in_ready = take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard <= 1'b0;
    end else if (take) begin
      discard <= in_strip && !in_last && (discard || unit_done);
    end
  end

  always_ff @(posedge clk) begin
    if (take && !discard && in_strip) begin
      collect_bytes[BEAT_BYTES*in_index[HEADER_W-1:0]+:BEAT_BYTES] <= in_data;
    end
  end

  // The unit entering the pipeline, with the completing beat merged in
  always_comb begin
    collect_valid = unit_done;
    collect = '0;
    collect.bytes = '0;
    if (in_strip) begin
      collect.bytes = collect_bytes;
      collect.bytes[BEAT_BYTES*in_index[HEADER_W-1:0]+:BEAT_BYTES] = in_data;
    end else begin
      collect.bytes[BEAT_BYTES-1:0] = in_data;
    end
    collect.keep = in_keep;
    collect.last = in_last;
    collect.user = in_user;
    collect.frame_len = in_frame_len;
    collect.strip = in_strip;
    collect.ipv6 = in_ipv6;
    collect.offset = in_payload_offset;
    collect.out_last = header_last;
  end

  // ---------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------

  logic out_valid;
  logic out_free;

  assign advance = out_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else if (advance) begin
      stage_valid <= {stage_valid[STAGES-2:0], collect_valid};
    end
  end

  // Stage 1: network header place and its fixed fields
  logic [HEADER_BYTES-1:0][7:0] bytes_1;
  logic [             7:0]      l3_next;

  assign bytes_1 = collect.bytes;

  always_comb begin
    l3_next = 8'd14;
    if (is_vlan({bytes_1[12], bytes_1[13]})) begin
      l3_next = is_vlan({bytes_1[16], bytes_1[17]}) ? 8'd22 : 8'd18;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      stage_unit[0] <= collect;
      stage_fields[0] <= '0;
      stage_fields[0].l3 <= l3_next;
      stage_fields[0].ihl <= bytes_1[l3_next][3:0];
      stage_fields[0].ip_length <= collect.ipv6 ?
          {bytes_1[8'(l3_next+8'd4)], bytes_1[8'(l3_next+8'd5)]} :
          {bytes_1[8'(l3_next+8'd2)], bytes_1[8'(l3_next+8'd3)]};
      stage_fields[0].ip_checksum <= {bytes_1[8'(l3_next+8'd10)], bytes_1[8'(l3_next+8'd11)]};
      stage_fields[0].next_header <= bytes_1[8'(l3_next+8'd6)];
      stage_fields[0].first_next <= bytes_1[8'(l3_next+8'd40)];
      stage_fields[0].first_length <= bytes_1[8'(l3_next+8'd41)];
    end
  end

  // Stage 2: TCP header after IPv4 or the first IPv6 extension
  fields_t fields_2;

  always_comb begin
    fields_2 = stage_fields[0];
    fields_2.second_start = OFFSET_W'(fields_2.l3) + OFFSET_W'(48) +
        OFFSET_W'({fields_2.first_length, 3'b000});
    fields_2.second_used = 1'b0;
    fields_2.tcp_guess = fields_2.l3 + {2'b00, fields_2.ihl, 2'b00};
    if (stage_unit[0].ipv6) begin
      if (!is_ext(fields_2.next_header)) begin
        fields_2.tcp_guess = fields_2.l3 + 8'd40;
      end else begin
        fields_2.tcp_guess   = 8'(fields_2.second_start);
        fields_2.second_used = is_ext(fields_2.first_next);
      end
    end
    fields_2.new_ip_length = 16'(stage_unit[0].offset) - 16'(fields_2.l3) -
        (stage_unit[0].ipv6 ? 16'd40 : 16'd0);
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      stage_unit[1]   <= stage_unit[0];
      stage_fields[1] <= fields_2;
    end
  end

  // Stage 3: second IPv6 extension
  fields_t fields_3;

  always_comb begin
    fields_3 = stage_fields[1];
    fields_3.tcp_start = fields_3.second_used ? 8'(fields_3.second_start + OFFSET_W'({
        stage_unit[1].bytes[8'(fields_3.second_start+OFFSET_W'(1))], 3'b000}) + OFFSET_W'(8)) :
        fields_3.tcp_guess;
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      stage_unit[2]   <= stage_unit[1];
      stage_fields[2] <= fields_3;
    end
  end

  // Stages 4 to 8 add the pseudo-header addresses and the TCP header,
  // without its checksum word, two adder levels a stage
  fields_t fields_4;

  always_comb begin
    logic [7:0] address_first;
    logic [7:0] address_end;
    fields_4 = stage_fields[2];
    address_first = fields_4.l3 + (stage_unit[2].ipv6 ? 8'd8 : 8'd12);
    address_end = fields_4.l3 + (stage_unit[2].ipv6 ? 8'd40 : 8'd20);
    fields_4.tcp_length = 16'(stage_unit[2].offset - fields_4.tcp_start);
    for (int quad = 0; quad < QUADS; quad++) begin
      fields_4.quad_sum[quad] = '0;
      for (int word = 0; word < 4; word++) begin
        logic [7:0] position;
        logic       used;
        position = 8'(2 * (4 * quad + word));
        used = ((position >= fields_4.tcp_start) && (position < stage_unit[2].offset) &&
                (position != fields_4.tcp_start + 8'd16)) ||
            ((position >= address_first) && (position < address_end));
        if (used) begin
          fields_4.quad_sum[quad] += 18'({
            stage_unit[2].bytes[position], stage_unit[2].bytes[position+8'd1]
          });
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      stage_unit[3]   <= stage_unit[2];
      stage_fields[3] <= fields_4;
    end
  end

  // Stage 5
  fields_t fields_5;

  always_comb begin
    fields_5 = stage_fields[3];
    for (int group = 0; group < GROUPS; group++) begin
      fields_5.group_sum[group] = '0;
      for (int quad = 0; quad < 4; quad++) begin
        fields_5.group_sum[group] += 20'(fields_5.quad_sum[4*group+quad]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      stage_unit[4]   <= stage_unit[3];
      stage_fields[4] <= fields_5;
    end
  end

  // Stage 6, with the IPv4 checksum sum
  fields_t fields_6;

  always_comb begin
    logic [15:0] ip_inverse;
    logic [15:0] length_inverse;
    fields_6 = stage_fields[4];
    for (int pair = 0; pair < 2; pair++) begin
      fields_6.pair_sum[pair] = '0;
      for (int group = 0; group < 4; group++) begin
        fields_6.pair_sum[pair] += 22'(fields_6.group_sum[4*pair+group]);
      end
    end
    ip_inverse = ~fields_6.ip_checksum;
    length_inverse = ~fields_6.ip_length;
    fields_6.ip_total = 18'(ip_inverse) + 18'(length_inverse) + 18'(fields_6.new_ip_length);
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      stage_unit[5]   <= stage_unit[4];
      stage_fields[5] <= fields_6;
    end
  end

  // Stage 7
  fields_t fields_7;

  always_comb begin
    fields_7 = stage_fields[5];
    fields_7.total = 24'(fields_7.pair_sum[0]) + 24'(fields_7.pair_sum[1]) + 24'd6 +
        24'(fields_7.tcp_length);
    fields_7.new_ip_checksum = ~fold20(20'(fields_7.ip_total));
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      stage_unit[6]   <= stage_unit[5];
      stage_fields[6] <= fields_7;
    end
  end

  // Stage 8: TCP checksum
  fields_t fields_8;

  always_comb begin
    logic [16:0] once;
    fields_8 = stage_fields[6];
    once = 17'(fields_8.total[15:0]) + 17'(fields_8.total[23:16]);
    fields_8.tcp_checksum = ~fold17(once);
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      stage_unit[7]   <= stage_unit[6];
      stage_fields[7] <= fields_8;
    end
  end

  // Stage 9: rewritten header, zero from the payload on
  unit_t   unit_9;
  // The last stage reads the rewritten fields only
  /* verilator lint_off UNUSEDSIGNAL */
  fields_t fields_9;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fields_9 = stage_fields[7];

  always_comb begin
    unit_9 = stage_unit[7];
    for (int index = 0; index < HEADER_BYTES; index++) begin
      logic [7:0] position;
      position = 8'(index);
      if (!stage_unit[7].strip) begin
        unit_9.bytes[index] = stage_unit[7].bytes[index];
      end else if (position >= stage_unit[7].offset) begin
        unit_9.bytes[index] = 8'h00;
      end else if (!stage_unit[7].ipv6 && position == fields_9.l3 + 8'd2) begin
        unit_9.bytes[index] = fields_9.new_ip_length[15:8];
      end else if (!stage_unit[7].ipv6 && position == fields_9.l3 + 8'd3) begin
        unit_9.bytes[index] = fields_9.new_ip_length[7:0];
      end else if (!stage_unit[7].ipv6 && position == fields_9.l3 + 8'd10) begin
        unit_9.bytes[index] = fields_9.new_ip_checksum[15:8];
      end else if (!stage_unit[7].ipv6 && position == fields_9.l3 + 8'd11) begin
        unit_9.bytes[index] = fields_9.new_ip_checksum[7:0];
      end else if (stage_unit[7].ipv6 && position == fields_9.l3 + 8'd4) begin
        unit_9.bytes[index] = fields_9.new_ip_length[15:8];
      end else if (stage_unit[7].ipv6 && position == fields_9.l3 + 8'd5) begin
        unit_9.bytes[index] = fields_9.new_ip_length[7:0];
      end else if (position == fields_9.tcp_start + 8'd16) begin
        unit_9.bytes[index] = fields_9.tcp_checksum[15:8];
      end else if (position == fields_9.tcp_start + 8'd17) begin
        unit_9.bytes[index] = fields_9.tcp_checksum[7:0];
      end
    end
    if (stage_unit[7].strip) begin
      unit_9.frame_len = stage_unit[7].offset < 8'(MIN_FRAME_BYTES) ?
          LEN_W'(MIN_FRAME_BYTES) : LEN_W'(stage_unit[7].offset);
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      stage_unit[8] <= unit_9;
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  // The output reads the frame fields of a unit only
  /* verilator lint_off UNUSEDSIGNAL */
  unit_t                out_unit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [HEADER_W-1:0] out_index;
  logic                 out_last;
  logic  [  KEEP_W-1:0] strip_keep;

  assign out_valid = stage_valid[STAGES-1];
  assign out_unit  = stage_unit[STAGES-1];
  assign out_last  = !out_unit.strip || (out_index == out_unit.out_last);
  assign out_free  = !out_valid || (tx_tready && out_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_index <= '0;
    end else if (out_valid && tx_tready) begin
      out_index <= out_last ? '0 : out_index + 1'b1;
    end
  end

  always_comb begin
    for (int lane = 0; lane < KEEP_W; lane++) begin
      strip_keep[lane] = !out_last || (out_unit.frame_len[BYTE_W-1:0] == '0) ||
          (lane < int'(out_unit.frame_len[BYTE_W-1:0]));
    end
  end

  assign tx_tvalid = rst_n && out_valid;
  assign tx_tdata = out_unit.bytes[BEAT_BYTES*out_index+:BEAT_BYTES];
  assign tx_tkeep = out_unit.strip ? strip_keep : out_unit.keep;
  assign tx_tlast = out_unit.strip ? out_last : out_unit.last;
  assign tx_tuser = out_unit.user;
  assign tx_frame_len = out_unit.frame_len;

endmodule
