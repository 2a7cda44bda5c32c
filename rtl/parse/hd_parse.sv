// =============================================================================
// hd_parse.sv: ingress parser, frame writer and flow classifier
// =============================================================================

// Beats pass straight through to the frame store, one per cycle. A frame's
// first beat is taken only when both output queues can hold its outcome, so
// every frame in flight already owns a queue entry and the pipeline never
// stalls. The header result and the stream sum meet at a fixed distance from
// the last beat, then the descriptor is written and, in the same cycle, the
// lookup or bypass entry enters its queue.
module hd_parse
  import hd_pkg::*;
  import hd_parse_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // The configuration record is shared; this unit reads its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  hd_cfg_t                             cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                rx_tvalid,
    output logic                                rx_tready,
    input  logic              [     DATA_W-1:0] rx_tdata,
    input  logic              [     KEEP_W-1:0] rx_tkeep,
    input  logic                                rx_tlast,
    input  logic              [  RX_USER_W-1:0] rx_tuser,
           hd_frame_wr_if.src                   frame_wr,
           hd_desc_wr_if.src                    desc_wr,
           hd_lookup_if.src                     lookup,
           hd_release_if.src                    bypass,
    output logic                                stat_rx_frame,
    output logic              [      LEN_W-1:0] stat_rx_bytes,
    output logic                                stat_bypass_frame,
    output logic              [ERR_CLASSES-1:0] stat_err_class
);

  localparam int JOIN_DELAY = HEADER_LATENCY - STREAM_LATENCY;
  localparam int LOOKUP_COUNT_W = $clog2(LOOKUP_QUEUE_DEPTH + 1);
  localparam int BYPASS_COUNT_W = $clog2(BYPASS_QUEUE_DEPTH + 1);
  localparam logic [BEAT_INDEX_W-1:0] INDEX_MAX = '1;

  if (JOIN_DELAY < 1) begin : g_bad_latency
    $error("hd_parse: the header path must be longer than the stream path");
  end

  // ---------------------------------------------------------------------------
  // Ingress
  // ---------------------------------------------------------------------------

  logic                    in_frame;
  logic                    lookup_room;
  logic                    bypass_room;
  logic                    take;
  logic                    accept;
  logic                    reserve;
  logic [             6:0] keep_bytes;
  logic [BEAT_INDEX_W-1:0] beat_index;
  logic [    HANDLE_W-1:0] frame_handle;
  logic [      TIME_W-1:0] frame_time;
  logic [    HANDLE_W-1:0] beat_handle;
  logic [      TIME_W-1:0] beat_time;

  // No ready while in reset
  assign take = rst_n && (in_frame || (lookup_room && bypass_room));
  assign frame_wr.valid = rx_tvalid && take;
  assign rx_tready = frame_wr.ready && take;
  assign accept = rx_tvalid && rx_tready;
  assign reserve = accept && !in_frame;
  assign keep_bytes = 7'($countones(rx_tkeep));

  assign frame_wr.data = rx_tdata;
  assign frame_wr.first = !in_frame;
  assign frame_wr.last = rx_tlast;
  assign frame_wr.bytes = keep_bytes;

  assign beat_handle = in_frame ? frame_handle : frame_wr.handle;
  assign beat_time = in_frame ? frame_time : rx_tuser;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame   <= 1'b0;
      beat_index <= '0;
    end else if (accept) begin
      in_frame   <= !rx_tlast;
      beat_index <= rx_tlast ? '0 : ((beat_index == INDEX_MAX) ? INDEX_MAX : beat_index + 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      frame_handle <= beat_handle;
      frame_time   <= beat_time;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat register
  // ---------------------------------------------------------------------------

  logic                        s0_valid;
  parse_beat_t                 s0_beat;
  logic         [HANDLE_W-1:0] s0_handle;
  logic         [  TIME_W-1:0] s0_time;
  parse_frame_t                s0_frame;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
    end else begin
      s0_valid <= accept;
    end
  end

  always_ff @(posedge clk) begin
    s0_beat.data  <= rx_tdata;
    s0_beat.last  <= rx_tlast;
    s0_beat.index <= beat_index;
    s0_beat.bytes <= keep_bytes;
    s0_handle     <= beat_handle;
    s0_time       <= beat_time;
  end

  assign s0_frame.handle    = s0_handle;
  assign s0_frame.frame_len = beat_end(s0_beat.index, s0_beat.bytes);
  assign s0_frame.timestamp = s0_time;

  // ---------------------------------------------------------------------------
  // Header and stream paths
  // ---------------------------------------------------------------------------

  // The result valid is read by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 header_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  parse_header_t        header;
  logic                 stream_valid;
  logic          [16:0] stream_sum;
  parse_frame_t         stream_frame;
  logic                 join_valid;
  logic          [16:0] join_sum;
  parse_frame_t         join_frame;

  hd_parse_header u_header (
      .clk         (clk),
      .rst_n       (rst_n),
      .field_mask  (cfg.field_mask),
      .toeplitz_key(cfg.toeplitz_key),
      .min_ttl     (cfg.min_ttl),
      .beat_valid  (s0_valid),
      .beat        (s0_beat),
      .result_valid(header_valid),
      .result      (header)
  );

  hd_parse_stream u_stream (
      .clk       (clk),
      .rst_n     (rst_n),
      .beat_valid(s0_valid),
      .beat      (s0_beat),
      .frame     (s0_frame),
      .sum_valid (stream_valid),
      .sum       (stream_sum),
      .sum_frame (stream_frame)
  );

  hd_parse_delay #(
      .WIDTH ($bits(parse_frame_t) + 17),
      .STAGES(JOIN_DELAY)
  ) u_join_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stream_valid),
      .in_data  ({stream_frame, stream_sum}),
      .out_valid(join_valid),
      .out_data ({join_frame, join_sum})
  );

  // ---------------------------------------------------------------------------
  // Join: frame-length checks and the L4 checksum
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic runt;
    logic non_ip;
    logic truncated;
    logic header_long;
    logic ext_chain;
    logic length;
    logic ip_csum;
    logic fragment;
    logic non_flow;
    logic l4_csum;
    logic land;
    logic ttl;
  } findings_t;

  typedef struct packed {
    logic                   is_ipv6;
    logic                   is_tcp;
    logic                   dir;
    hd_key_t                key;
    logic [FLOW_ID_W-1:0]   flow_id;
    logic [BUCKET_BITS-1:0] bucket2;
    logic [FP_W-1:0]        fp;
    hd_tcp_hdr_t            tcp;
    logic [7:0]             ttl;
    logic [7:0]             payload_offset;
    logic [LEN_W-1:0]       payload_len;
  } fields_t;

  logic         truncated;
  logic         j1_valid;
  findings_t    j1_findings;
  fields_t      j1_header;
  parse_frame_t j1_frame;

  assign truncated = header.walk_stop && (LEN_W'(header.stop_end) > join_frame.frame_len);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      j1_valid <= 1'b0;
    end else begin
      j1_valid <= join_valid;
    end
  end

  always_ff @(posedge clk) begin
    j1_header.is_ipv6 <= header.is_ipv6;
    j1_header.is_tcp <= header.is_tcp;
    j1_header.dir <= header.dir;
    j1_header.key <= header.key;
    j1_header.flow_id <= header.flow_id;
    j1_header.bucket2 <= header.bucket2;
    j1_header.fp <= header.fp;
    j1_header.tcp <= header.tcp;
    j1_header.ttl <= header.ttl;
    j1_header.payload_offset <= header.payload_offset;
    j1_header.payload_len <= header.payload_len;
    j1_frame <= join_frame;
    j1_findings.runt <= join_frame.frame_len < LEN_W'(MIN_FRAME_BYTES);
    j1_findings.non_ip <= header.flags.non_ip;
    j1_findings.truncated <= truncated;
    j1_findings.header_long <= header.walk_stop && !truncated;
    j1_findings.ext_chain <= header.flags.ext_chain;
    j1_findings.length       <= header.flags.length ||
        (join_frame.frame_len > LEN_W'(MAX_FRAME_BYTES)) ||
        (header.ip_end > IP_END_W'(join_frame.frame_len));
    j1_findings.ip_csum <= header.flags.ip_csum;
    j1_findings.fragment <= header.flags.fragment;
    j1_findings.non_flow <= header.flags.non_flow;
    j1_findings.l4_csum <= header.flags.l4_zero || (header.l4_check && !ones_zero(
        18'(header.l4_sum) + 18'(join_sum)
    ));
    j1_findings.land <= header.flags.land;
    j1_findings.ttl <= header.flags.ttl;
  end

  // ---------------------------------------------------------------------------
  // Error class and outputs
  // ---------------------------------------------------------------------------

  hd_err_e            error;
  logic        [15:0] drop_classes;
  logic               lookup_push;
  logic               bypass_push;
  hd_release_t        bypass_entry;
  hd_lookup_t         lookup_entry;

  always_comb begin
    if (j1_findings.runt) error = ERR_RUNT;
    else if (j1_findings.non_ip) error = ERR_NON_IP;
    else if (j1_findings.truncated) error = ERR_TRUNCATED;
    else if (j1_findings.header_long) error = ERR_HDR_LONG;
    else if (j1_findings.ext_chain) error = ERR_EXT_CHAIN;
    else if (j1_findings.length) error = ERR_LENGTH;
    else if (j1_findings.ip_csum) error = ERR_IP_CSUM;
    else if (j1_findings.fragment) error = ERR_FRAGMENT;
    else if (j1_findings.non_flow) error = ERR_NON_FLOW;
    else if (j1_findings.l4_csum) error = ERR_L4_CSUM;
    else if (j1_findings.land) error = ERR_LAND;
    else if (j1_findings.ttl) error = ERR_TTL;
    else error = ERR_NONE;
  end

  // Class 0 (no error) is never dropped here
  assign drop_classes = {{(16 - ERR_CLASSES) {1'b0}}, cfg.err_drop[ERR_CLASSES-1:1], 1'b0};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_wr.valid     <= 1'b0;
      lookup_push       <= 1'b0;
      bypass_push       <= 1'b0;
      stat_rx_frame     <= 1'b0;
      stat_bypass_frame <= 1'b0;
      stat_err_class    <= '0;
    end else begin
      desc_wr.valid     <= j1_valid;
      lookup_push       <= j1_valid && (error == ERR_NONE) && cfg.enable;
      bypass_push       <= j1_valid && ((error != ERR_NONE) || !cfg.enable);
      stat_rx_frame     <= j1_valid;
      stat_bypass_frame <= j1_valid && ((error != ERR_NONE) || !cfg.enable);
      stat_err_class    <= (j1_valid && (error != ERR_NONE)) ? ERR_CLASSES'(1) << error : '0;
    end
  end

  always_ff @(posedge clk) begin
    desc_wr.handle              <= j1_frame.handle;
    desc_wr.desc.err            <= error;
    desc_wr.desc.is_ipv6        <= j1_header.is_ipv6;
    desc_wr.desc.is_tcp         <= j1_header.is_tcp;
    desc_wr.desc.dir            <= j1_header.dir;
    desc_wr.desc.key            <= j1_header.key;
    desc_wr.desc.flow_id        <= j1_header.flow_id;
    desc_wr.desc.bucket1        <= j1_header.flow_id[BUCKET_BITS-1:0];
    desc_wr.desc.bucket2        <= j1_header.bucket2;
    desc_wr.desc.fp             <= j1_header.fp;
    desc_wr.desc.tcp            <= j1_header.tcp;
    desc_wr.desc.ttl            <= j1_header.ttl;
    desc_wr.desc.payload_offset <= j1_header.payload_offset;
    desc_wr.desc.payload_len    <= j1_header.payload_len;
    desc_wr.desc.frame_len      <= j1_frame.frame_len;
    desc_wr.desc.timestamp      <= j1_frame.timestamp;
    stat_rx_bytes               <= j1_frame.frame_len;
    bypass_entry.handle         <= j1_frame.handle;
    bypass_entry.strip          <= 1'b0;
    if (!cfg.enable) begin
      bypass_entry.verdict <= cfg.disabled_drop ? VERDICT_DROP : VERDICT_FORWARD;
    end else begin
      bypass_entry.verdict <= drop_classes[error] ? VERDICT_DROP : VERDICT_FORWARD;
    end
  end

  assign lookup_entry = '{
          kind: TASK_PACKET,
          handle: desc_wr.handle,
          key: desc_wr.desc.key,
          flow_id: desc_wr.desc.flow_id,
          bucket1: desc_wr.desc.bucket1,
          bucket2: desc_wr.desc.bucket2,
          fp: desc_wr.desc.fp,
          is_tcp: desc_wr.desc.is_tcp,
          dir: desc_wr.desc.dir,
          tcp_flags: desc_wr.desc.tcp.flags,
          seq: desc_wr.desc.tcp.seq,
          ack: desc_wr.desc.tcp.ack,
          timestamp: desc_wr.desc.timestamp,
          slot_valid: 1'b0,
          slot: '0
      };

  // ---------------------------------------------------------------------------
  // Output queues
  // ---------------------------------------------------------------------------

  // Read by the checker, which proves the reservations cover them
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      lookup_in_ready;
  logic                      bypass_in_ready;
  logic [LOOKUP_COUNT_W-1:0] lookup_count;
  logic [BYPASS_COUNT_W-1:0] bypass_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LOOKUP_COUNT_W-1:0] lookup_used;
  logic [BYPASS_COUNT_W-1:0] bypass_used;
  logic                      lookup_pop;
  logic                      bypass_pop;

  hd_fifo_ram #(
      .WIDTH($bits(hd_lookup_t)),
      .DEPTH(LOOKUP_QUEUE_DEPTH)
  ) u_lookup_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lookup_push),
      .in_ready (lookup_in_ready),
      .in_data  (lookup_entry),
      .out_valid(lookup.valid),
      .out_ready(lookup.ready),
      .out_data (lookup.req),
      .count    (lookup_count)
  );

  hd_fifo #(
      .WIDTH($bits(hd_release_t)),
      .DEPTH(BYPASS_QUEUE_DEPTH)
  ) u_bypass_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bypass_push),
      .in_ready (bypass_in_ready),
      .in_data  (bypass_entry),
      .out_valid(bypass.valid),
      .out_ready(bypass.ready),
      .out_data (bypass.rel),
      .count    (bypass_count)
  );

  assign lookup_pop = lookup.valid && lookup.ready;
  assign bypass_pop = bypass.valid && bypass.ready;

  // Each frame reserves an entry in both queues at its first beat and gives
  // back the one it does not use when its outcome is known
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_used <= '0;
      bypass_used <= '0;
    end else begin
      lookup_used <= lookup_used + LOOKUP_COUNT_W'(reserve) - LOOKUP_COUNT_W'(bypass_push) -
          LOOKUP_COUNT_W'(lookup_pop);
      bypass_used <= bypass_used + BYPASS_COUNT_W'(reserve) - BYPASS_COUNT_W'(lookup_push) -
          BYPASS_COUNT_W'(bypass_pop);
    end
  end

  assign lookup_room = lookup_used < LOOKUP_COUNT_W'(LOOKUP_QUEUE_DEPTH);
  assign bypass_room = bypass_used < BYPASS_COUNT_W'(BYPASS_QUEUE_DEPTH);

endmodule
