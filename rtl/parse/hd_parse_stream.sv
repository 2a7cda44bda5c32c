// =============================================================================
// hd_parse_stream.sv: L4 checksum sum of the bytes past the header window
// =============================================================================

// The header stages sum the L4 bytes inside the first four beats; this path
// sums the rest of the IP payload, one beat per cycle. The IP end is taken
// early from beat 0, in time for beat 4. Bytes past the IP end (Ethernet
// padding) are left out. The result for a frame appears STREAM_LATENCY
// cycles after its last beat.
module hd_parse_stream
  import hd_pkg::*;
  import hd_parse_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                beat_valid,
    // The byte count arrives in the frame record
    /* verilator lint_off UNUSEDSIGNAL */
    input  parse_beat_t         beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  parse_frame_t        frame,
    output logic                sum_valid,
    output logic         [16:0] sum,
    output parse_frame_t        sum_frame
);

  typedef logic [BEAT_BYTES-1:0][7:0] window_t;

  localparam int TREE_WORDS = BEAT_BYTES / 2;
  localparam int TREE_LATENCY = tree_latency(TREE_WORDS);

  typedef struct packed {
    logic         first;
    logic         last;
    parse_frame_t frame;
  } side_t;

  // ---------------------------------------------------------------------------
  // IP end from beat 0
  // ---------------------------------------------------------------------------

  // Only the type and length fields of beat 0 are read
  /* verilator lint_off UNUSEDSIGNAL */
  window_t                data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [        15:0] type_outer;
  logic    [        15:0] type_inner;
  logic    [        15:0] type_last;
  logic                   tagged_outer;
  logic                   tagged_inner;
  logic                   ipv6;
  logic    [        15:0] length_field;
  logic    [         6:0] early_base;
  logic    [        15:0] early_length;
  logic    [IP_END_W-1:0] ip_end;

  assign data         = beat.data;
  assign type_outer   = {data[12], data[13]};
  assign type_inner   = {data[16], data[17]};
  assign type_last    = {data[20], data[21]};
  assign tagged_outer = is_tpid(type_outer);
  assign tagged_inner = tagged_outer && is_tpid(type_inner);

  always_comb begin
    if (tagged_inner) begin
      ipv6         = type_last == ETHERTYPE_IPV6;
      length_field = ipv6 ? {data[26], data[27]} : {data[24], data[25]};
    end else if (tagged_outer) begin
      ipv6         = type_inner == ETHERTYPE_IPV6;
      length_field = ipv6 ? {data[22], data[23]} : {data[20], data[21]};
    end else begin
      ipv6         = type_outer == ETHERTYPE_IPV6;
      length_field = ipv6 ? {data[18], data[19]} : {data[16], data[17]};
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid && (beat.index == '0)) begin
      early_base <= 7'd14 + (tagged_outer ? 7'd4 : 7'd0) + (tagged_inner ? 7'd4 : 7'd0) +
          (ipv6 ? 7'd40 : 7'd0);
      early_length <= length_field;
    end
  end

  // ---------------------------------------------------------------------------
  // Byte count per beat
  // ---------------------------------------------------------------------------

  logic signed [IP_END_W:0] remaining;
  logic                     m1_valid;
  logic        [DATA_W-1:0] m1_data;
  logic        [       6:0] m1_count;
  side_t                    m1_side;

  assign remaining = $signed({1'b0, ip_end}) - $signed((IP_END_W + 1)'({beat.index, 6'b0}));

  always_ff @(posedge clk) begin
    ip_end <= IP_END_W'(early_base) + IP_END_W'(early_length);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m1_valid <= 1'b0;
    end else begin
      m1_valid <= beat_valid;
    end
  end

  // Beats inside the header window are summed by the header stages
  always_ff @(posedge clk) begin
    m1_data       <= beat.data;
    m1_side.first <= beat.index == '0;
    m1_side.last  <= beat.last;
    m1_side.frame <= frame;
    if ((beat.index < BEAT_INDEX_W'(HEADER_BEATS)) || (remaining <= 0)) begin
      m1_count <= 7'd0;
    end else if (remaining >= (IP_END_W + 1)'(BEAT_BYTES)) begin
      m1_count <= 7'(BEAT_BYTES);
    end else begin
      m1_count <= remaining[6:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Beat sum
  // ---------------------------------------------------------------------------

  logic [TREE_WORDS-1:0][15:0] words;
  logic [16+$clog2(TREE_WORDS)-1:0] beat_sum;
  logic [TREE_LATENCY-1:0] valid_line;
  side_t [TREE_LATENCY-1:0] side_line;

  always_comb begin
    window_t bytes;
    bytes = m1_data;
    for (int index = 0; index < TREE_WORDS; index++) begin
      words[index] = {
        (7'(2 * index) < m1_count) ? bytes[2*index] : 8'h0,
        (7'(2 * index + 1) < m1_count) ? bytes[2*index+1] : 8'h0
      };
    end
  end

  hd_parse_csum_tree #(
      .WORDS(TREE_WORDS)
  ) u_tree (
      .clk  (clk),
      .words(words),
      .sum  (beat_sum)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_line <= '0;
    end else begin
      valid_line <= {valid_line[TREE_LATENCY-2:0], m1_valid};
    end
  end

  always_ff @(posedge clk) begin
    side_line <= {side_line[TREE_LATENCY-2:0], m1_side};
  end

  // ---------------------------------------------------------------------------
  // Frame sum
  // ---------------------------------------------------------------------------

  logic                tree_valid;
  side_t               tree_side;
  logic         [31:0] total;
  logic         [31:0] frame_total;
  logic                total_valid;
  parse_frame_t        total_frame;

  assign tree_valid = valid_line[TREE_LATENCY-1];
  assign tree_side  = side_line[TREE_LATENCY-1];
  assign total      = (tree_side.first ? 32'h0 : frame_total) + 32'(beat_sum);

  always_ff @(posedge clk) begin
    if (tree_valid) begin
      frame_total <= total;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      total_valid <= 1'b0;
      sum_valid   <= 1'b0;
    end else begin
      total_valid <= tree_valid && tree_side.last;
      sum_valid   <= total_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tree_valid && tree_side.last) begin
      total_frame <= tree_side.frame;
    end
    sum       <= fold17(frame_total);
    sum_frame <= total_frame;
  end

endmodule
