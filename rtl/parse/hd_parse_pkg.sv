// =============================================================================
// hd_parse_pkg.sv: parser stage records and constants
// =============================================================================

// Shared by the parser's modules; each uses only some of them
/* verilator lint_off UNUSEDPARAM */
package hd_parse_pkg;
  import hd_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int HEADER_BEATS = MAX_HEADER_BYTES / BEAT_BYTES;
  localparam int BEAT_INDEX_W = 9;
  localparam int WALK_W = 12;
  localparam int IP_END_W = 17;
  localparam int OPTION_BYTES = 40;
  localparam int LOOKUP_QUEUE_DEPTH = 32;
  localparam int BYPASS_QUEUE_DEPTH = 32;

  // The payload offset is an 8-bit field, so the headers must end within
  // this many bytes of the frame start
  localparam int HEADER_END_MAX = MAX_HEADER_BYTES - 1;

  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_IPV6 = 16'h86DD;
  localparam logic [15:0] TPID_CTAG = 16'h8100;
  localparam logic [15:0] TPID_STAG = 16'h88A8;

  localparam logic [7:0] PROTO_HOP_BY_HOP = 8'd0;
  localparam logic [7:0] PROTO_TCP = 8'd6;
  localparam logic [7:0] PROTO_UDP = 8'd17;
  localparam logic [7:0] PROTO_ROUTING = 8'd43;
  localparam logic [7:0] PROTO_FRAGMENT = 8'd44;
  localparam logic [7:0] PROTO_DEST_OPTIONS = 8'd60;

  // ---------------------------------------------------------------------------
  // Stage latencies (cycles)
  // ---------------------------------------------------------------------------

  // One adder level in the first stage, then two per stage
  function automatic int tree_latency(int words);
    return $clog2(words) / 2 + 1;
  endfunction

  // From the beat register to the header result register
  localparam int HEADER_LATENCY = 12;
  // From the beat register to the stream sum register
  localparam int STREAM_LATENCY = 6;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------

  // One accepted ingress beat
  typedef struct packed {
    logic [DATA_W-1:0]       data;
    logic                    last;
    logic [BEAT_INDEX_W-1:0] index;
    logic [6:0]              bytes;
  } parse_beat_t;

  // Frame facts known at the last beat
  typedef struct packed {
    logic [HANDLE_W-1:0] handle;
    logic [LEN_W-1:0]    frame_len;
    logic [TIME_W-1:0]   timestamp;
  } parse_frame_t;

  // Header findings in precedence order; each is exact only while no finding
  // of higher precedence is set. A walk that stops at a header ending past
  // the frame or past the header window is resolved at the frame's end.
  typedef struct packed {
    logic non_ip;
    logic ext_chain;
    logic length;
    logic ip_csum;
    logic fragment;
    logic non_flow;
    logic l4_zero;
    logic land;
    logic ttl;
  } parse_flags_t;

  typedef struct packed {
    parse_flags_t           flags;
    logic                   walk_stop;
    logic [WALK_W-1:0]      stop_end;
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
    logic [IP_END_W-1:0]    ip_end;
    logic                   l4_check;
    logic [16:0]            l4_sum;
  } parse_header_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  // A one's complement sum is zero (either form) when the value is a
  // multiple of 0xFFFF; the callers keep their values below 0x30000
  function automatic logic ones_zero(logic [17:0] value);
    return (value == 18'h0_0000) || (value == 18'h0_FFFF) || (value == 18'h1_FFFE) ||
        (value == 18'h2_FFFD);
  endfunction

  // Fold a raw sum of 16-bit words to at most 17 bits, keeping it modulo 0xFFFF
  function automatic logic [16:0] fold17(logic [31:0] value);
    return 17'(value[15:0]) + 17'(value[31:16]);
  endfunction

  // Frame length at the end of a beat, held at the largest length field value
  function automatic logic [LEN_W-1:0] beat_end(logic [BEAT_INDEX_W-1:0] index, logic [6:0] bytes);
    logic [BEAT_INDEX_W+6:0] total;
    total = {index, 6'b0} + (BEAT_INDEX_W + 7)'(bytes);
    return (total > (BEAT_INDEX_W + 7)'({LEN_W{1'b1}})) ? '1 : total[LEN_W-1:0];
  endfunction

  function automatic logic is_tpid(logic [15:0] value);
    return (value == TPID_CTAG) || (value == TPID_STAG);
  endfunction

  function automatic logic is_ext(logic [7:0] value);
    return (value == PROTO_HOP_BY_HOP) || (value == PROTO_ROUTING) || (value == PROTO_DEST_OPTIONS);
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
