// =============================================================================
// hd_scan.sv: one scan lane, one payload byte per cycle
// =============================================================================

module hd_scan
  import hd_pkg::*;
#(
    localparam int LIST_INDEX_W = $clog2(OUTPUT_LIST_ENTRIES),
    localparam int LIST_COUNT_W = $clog2(PATTERNS + 1),
    localparam int TRANS_W      = STATE_W + 1,
    localparam int TRANS_ADDR_W = STATE_W + CLASS_W,
    localparam int INFO_W       = LIST_INDEX_W + LIST_COUNT_W,
    localparam int HIT_COUNT_W  = $clog2(HIT_BLOCK_MAX + 1),
    localparam int HIT_WORD_W   = $clog2(HIT_BLOCK_MAX / (HOST_DATA_W / 32))
) (
    input logic clk,
    input logic rst_n,

    // Job
    input  logic                      start,
    input  logic        [ PAGE_W-1:0] start_page,
    input  logic        [  LEN_W-1:0] start_byte,
    input  logic        [  LEN_W-1:0] length,
    input  logic        [STATE_W-1:0] start_state,
    output logic                      done,
    output logic        [STATE_W-1:0] final_state,
    output hd_verdict_e               verdict,
    output logic                      hit_found,

    // Frame reads
    output logic              frame_req_valid,
    input  logic              frame_req_ready,
    output logic [PAGE_W-1:0] frame_req_page,
    output logic [BEAT_W-1:0] frame_req_beat,
    input  logic              frame_rsp_valid,
    input  logic [DATA_W-1:0] frame_rsp_data,
    input  logic [PAGE_W-1:0] frame_rsp_next_page,

    // Hit block
    output logic                   flush_valid,
    input  logic                   flush_done,
    output logic [HIT_COUNT_W-1:0] flush_count,
    output logic                   flush_continuation,
    input  logic [ HIT_WORD_W-1:0] flush_word,
    output logic [HOST_DATA_W-1:0] flush_data,

    // Automaton port
    input  logic                           loaded,
    output logic                           class_read,
    output logic        [             7:0] class_byte,
    input  logic        [     CLASS_W-1:0] class_data,
    output logic                           trans_read,
    output logic        [TRANS_ADDR_W-1:0] trans_address,
    input  logic        [     TRANS_W-1:0] trans_data,
    output logic                           info_read,
    output logic        [     STATE_W-1:0] info_state,
    input  logic        [      INFO_W-1:0] info_data,
    output logic                           list_read,
    output logic        [LIST_INDEX_W-1:0] list_index,
    input  logic        [   PATTERN_W-1:0] list_data,
    output logic                           action_read,
    output logic        [   PATTERN_W-1:0] action_pattern,
    input  hd_verdict_e                    action_data
);

  localparam int BUFFER_BEATS = 4;
  localparam int TRACK_DEPTH = 8;
  localparam int WALK_DEPTH = 8;
  localparam int BYTE_W = $clog2(BEAT_BYTES);
  localparam int PAGE_SHIFT = $clog2(PAGE_BYTES);
  localparam int PAGE_INDEX_W = LEN_W - PAGE_SHIFT;
  localparam int CREDIT_W = $clog2(BUFFER_BEATS + 1);
  localparam int WALK_COUNT_W = $clog2(WALK_DEPTH + 1);
  localparam int OFFSET_W = 32 - PATTERN_W;
  localparam int WORD_ENTRIES = HOST_DATA_W / 32;
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS_PER_PAGE - 1);

  typedef struct packed {
    logic link_only;
    logic first;
  } track_t;

  typedef struct packed {
    logic [LIST_COUNT_W-1:0] count;
    logic [LIST_INDEX_W-1:0] index;
    logic [LEN_W-1:0]        offset;
  } walk_t;

  // ---------------------------------------------------------------------------
  // Job registers
  // ---------------------------------------------------------------------------

  logic                    scanning;
  logic [PAGE_INDEX_W-1:0] last_page_index;
  logic [      BEAT_W-1:0] last_beat;
  logic [PAGE_INDEX_W-1:0] first_page_index;
  logic [      BEAT_W-1:0] first_beat;
  logic [     STATE_W-1:0] start_state_q;

  always_ff @(posedge clk) begin
    if (start) begin
      {last_page_index, last_beat} <= (PAGE_INDEX_W + BEAT_W)'((start_byte + length - LEN_W'(1)) >> BYTE_W);
      first_page_index <= start_byte[LEN_W-1:PAGE_SHIFT];
      first_beat <= start_byte[PAGE_SHIFT-1:BYTE_W];
      start_state_q <= start_state;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame read requests
  // ---------------------------------------------------------------------------

  // Pages before the first scanned byte are read once each for their link
  logic                      gen_active;
  logic                      gen_need_link;
  logic                      gen_first;
  logic   [      PAGE_W-1:0] gen_page;
  logic   [PAGE_INDEX_W-1:0] gen_page_index;
  logic   [      BEAT_W-1:0] gen_beat;
  logic                      gen_link_only;
  logic                      gen_last;
  logic                      gen_advance;
  logic                      link_valid;
  logic   [      PAGE_W-1:0] link_page;
  logic   [    CREDIT_W-1:0] credits;
  logic                      request_fire;

  logic                      track_in_ready;
  track_t                    track_out;
  track_t                    track_in;

  logic                      beat_valid;
  logic   [      DATA_W-1:0] beat_data;
  logic                      beat_pop;
  logic                      credit_return;

  assign gen_link_only = gen_page_index < first_page_index;
  assign gen_last = (gen_page_index == last_page_index) && (gen_beat == last_beat);
  assign gen_advance = gen_active && gen_need_link && link_valid;

  assign frame_req_valid = gen_active && !gen_need_link && track_in_ready &&
      (gen_link_only || (credits != CREDIT_W'(BUFFER_BEATS)));
  assign frame_req_page = gen_page;
  assign frame_req_beat = gen_link_only ? '0 : gen_beat;
  assign request_fire = frame_req_valid && frame_req_ready;
  assign track_in = '{link_only: gen_link_only, first: gen_first};
  assign credit_return = beat_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_active    <= 1'b0;
      gen_need_link <= 1'b0;
      gen_first     <= 1'b0;
      credits       <= '0;
    end else begin
      if (start) begin
        gen_active    <= 1'b1;
        gen_need_link <= 1'b0;
        gen_first     <= 1'b1;
      end else if (request_fire) begin
        gen_first <= 1'b0;
        if (gen_link_only || (gen_beat == LAST_BEAT && !gen_last)) begin
          gen_need_link <= 1'b1;
        end
        if (!gen_link_only && gen_last) begin
          gen_active <= 1'b0;
        end
      end else if (gen_advance) begin
        gen_need_link <= 1'b0;
        gen_first     <= 1'b1;
      end
      credits <= credits + CREDIT_W'(request_fire && !gen_link_only) - CREDIT_W'(credit_return);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      gen_page <= start_page;
      gen_page_index <= '0;
      gen_beat <= (start_byte[LEN_W-1:PAGE_SHIFT] == '0) ? start_byte[PAGE_SHIFT-1:BYTE_W] : '0;
    end else if (request_fire && !gen_link_only && !gen_last && gen_beat != LAST_BEAT) begin
      gen_beat <= gen_beat + 1'b1;
    end else if (gen_advance) begin
      gen_page       <= link_page;
      gen_page_index <= gen_page_index + 1'b1;
      gen_beat       <= (gen_page_index + 1'b1 == first_page_index) ? first_beat : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame read responses
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_valid <= 1'b0;
    end else if (frame_rsp_valid && track_out.first) begin
      link_valid <= 1'b1;
    end else if (gen_advance || start) begin
      link_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_rsp_valid && track_out.first) begin
      link_page <= frame_rsp_next_page;
    end
  end

  // Responses arrive in request order and only for requests made, so the
  // tracking entry is always there and the beat buffer always has room
  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH($bits(track_t)),
      .DEPTH(TRACK_DEPTH)
  ) u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (request_fire),
      .in_ready (track_in_ready),
      .in_data  (track_in),
      .out_valid(),
      .out_ready(frame_rsp_valid),
      .out_data (track_out),
      .count    ()
  );

  hd_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(BUFFER_BEATS)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (frame_rsp_valid && !track_out.link_only),
      .in_ready (),
      .in_data  (frame_rsp_data),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data (beat_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Byte stream and class lookahead
  // ---------------------------------------------------------------------------

  logic [BYTE_W-1:0] byte_position;
  logic [ LEN_W-1:0] bytes_left;
  logic [ LEN_W-1:0] byte_offset;
  logic              byte_fire;

  logic              p1_valid;
  logic [ LEN_W-1:0] p1_offset;
  logic              p1_fire;
  logic              first_transition;
  logic              p2_valid;
  logic [ LEN_W-1:0] p2_offset;
  logic              p3_valid;
  logic [ LEN_W-1:0] p3_offset;
  logic              walk_room;

  assign byte_fire  = scanning && beat_valid && (bytes_left != '0) && (!p1_valid || p1_fire);
  assign beat_pop   = byte_fire && ((byte_position == '1) || (bytes_left == LEN_W'(1)));

  assign class_read = byte_fire;
  assign class_byte = beat_data[8*byte_position+:8];

  always_ff @(posedge clk) begin
    if (start) begin
      byte_position <= start_byte[BYTE_W-1:0];
      bytes_left    <= length;
      byte_offset   <= '0;
    end else if (byte_fire) begin
      byte_position <= byte_position + 1'b1;
      bytes_left    <= bytes_left - 1'b1;
      byte_offset   <= byte_offset + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Automaton loop
  // ---------------------------------------------------------------------------

  // The transition RAM's output register is the state register. It is read
  // only when a byte advances, so it holds the state through every stall.
  assign p1_fire = p1_valid && walk_room;
  assign trans_read = p1_fire;
  assign trans_address = {first_transition ? start_state_q : trans_data[STATE_W-1:0], class_data};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid         <= 1'b0;
      p2_valid         <= 1'b0;
      p3_valid         <= 1'b0;
      first_transition <= 1'b0;
    end else begin
      if (byte_fire) begin
        p1_valid <= 1'b1;
      end else if (p1_fire) begin
        p1_valid <= 1'b0;
      end
      if (start) begin
        first_transition <= 1'b1;
      end else if (p1_fire) begin
        first_transition <= 1'b0;
      end
      p2_valid <= p1_fire;
      p3_valid <= info_read;
    end
  end

  always_ff @(posedge clk) begin
    if (byte_fire) begin
      p1_offset <= byte_offset;
    end
    if (p1_fire) begin
      p2_offset <= p1_offset;
    end
    if (info_read) begin
      p3_offset <= p2_offset;
    end
  end

  // Output lookup of states that have outputs
  assign info_read  = p2_valid && trans_data[STATE_W] && loaded;
  assign info_state = trans_data[STATE_W-1:0];

  // ---------------------------------------------------------------------------
  // Output list walk
  // ---------------------------------------------------------------------------

  logic  [WALK_COUNT_W-1:0] walk_count;
  logic                     walk_push;
  walk_t                    walk_in;
  logic                     walk_out_valid;
  walk_t                    walk_out;
  logic                     walk_pop;
  logic                     walk_active;
  logic  [LIST_INDEX_W-1:0] walk_index;
  logic  [LIST_COUNT_W-1:0] walk_left;
  logic  [       LEN_W-1:0] walk_offset;
  logic                     walk_issue;

  logic                     l2_valid;
  logic  [       LEN_W-1:0] l2_offset;
  logic                     l3_valid;
  logic  [       LEN_W-1:0] l3_offset;
  logic  [   PATTERN_W-1:0] l3_pattern;

  logic  [ HIT_COUNT_W-1:0] hit_count;
  logic  [ HIT_COUNT_W-1:0] hit_reserved;
  logic                     hit_room;

  // At most three pushes can follow a transition read: p2, p3 and its own
  assign walk_room = walk_count <= WALK_COUNT_W'(WALK_DEPTH - 3);
  assign walk_in = '{
          count: info_data[INFO_W-1-:LIST_COUNT_W],
          index: info_data[LIST_INDEX_W-1:0],
          offset: p3_offset
      };
  assign walk_push = p3_valid && (walk_in.count != '0);

  // Room is kept by walk_room, so the push side needs no ready
  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH($bits(walk_t)),
      .DEPTH(WALK_DEPTH)
  ) u_walk (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (walk_push),
      .in_ready (),
      .in_data  (walk_in),
      .out_valid(walk_out_valid),
      .out_ready(walk_pop),
      .out_data (walk_out),
      .count    (walk_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign hit_reserved = hit_count + HIT_COUNT_W'(l2_valid) + HIT_COUNT_W'(l3_valid);
  assign hit_room = !flush_valid && (hit_reserved < HIT_COUNT_W'(HIT_BLOCK_MAX));
  assign walk_issue = walk_active && hit_room;
  assign walk_pop = walk_out_valid &&
      (!walk_active || (walk_issue && walk_left == LIST_COUNT_W'(1)));

  assign list_read = walk_issue;
  assign list_index = walk_index;
  assign action_read = l2_valid;
  assign action_pattern = list_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_active <= 1'b0;
      l2_valid    <= 1'b0;
      l3_valid    <= 1'b0;
    end else begin
      if (walk_pop) begin
        walk_active <= 1'b1;
      end else if (walk_issue && walk_left == LIST_COUNT_W'(1)) begin
        walk_active <= 1'b0;
      end
      l2_valid <= walk_issue;
      l3_valid <= l2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_pop) begin
      walk_index  <= walk_out.index;
      walk_left   <= walk_out.count;
      walk_offset <= walk_out.offset;
    end else if (walk_issue) begin
      walk_index <= walk_index + 1'b1;
      walk_left  <= walk_left - 1'b1;
    end
    if (walk_issue) begin
      l2_offset <= walk_offset;
    end
    if (l2_valid) begin
      l3_offset  <= l2_offset;
      l3_pattern <= list_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Hit buffer and verdict
  // ---------------------------------------------------------------------------

  hd_hit_entry_t hit_buffer[HIT_BLOCK_MAX];
  logic          drained;

  assign hit_found = l3_valid;
  assign drained = scanning && (bytes_left == '0) && !p1_valid && !p2_valid && !p3_valid &&
      !walk_out_valid && !walk_active && !l2_valid && !l3_valid;

  always_ff @(posedge clk) begin
    if (l3_valid) begin
      hit_buffer[hit_count[HIT_COUNT_W-2:0]] <= '{
          pattern: l3_pattern,
          offset: OFFSET_W'(l3_offset)
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scanning           <= 1'b0;
      done               <= 1'b0;
      flush_valid        <= 1'b0;
      flush_continuation <= 1'b0;
      hit_count          <= '0;
      verdict            <= VERDICT_FORWARD;
    end else begin
      done <= 1'b0;
      if (start) begin
        scanning           <= 1'b1;
        flush_continuation <= 1'b0;
        hit_count          <= '0;
        verdict            <= VERDICT_FORWARD;
      end else if (flush_valid) begin
        if (flush_done) begin
          flush_valid        <= 1'b0;
          flush_continuation <= 1'b1;
          hit_count          <= '0;
        end
      end else if (hit_count == HIT_COUNT_W'(HIT_BLOCK_MAX)) begin
        flush_valid <= 1'b1;
      end else if (drained) begin
        if (hit_count != '0) begin
          flush_valid <= 1'b1;
        end else begin
          scanning <= 1'b0;
          done     <= 1'b1;
        end
      end
      if (l3_valid) begin
        hit_count <= hit_count + 1'b1;
        verdict   <= verdict_max(verdict, action_data);
      end
    end
  end

  assign final_state = loaded ? trans_data[STATE_W-1:0] : '0;
  assign flush_count = hit_count;

  // Four entries to a word, entry 0 in the low bits, unused entries zero
  always_comb begin
    flush_data = '0;
    for (int entry = 0; entry < WORD_ENTRIES; entry++) begin
      if ({flush_word, 2'(entry)} < hit_count[HIT_COUNT_W-2:0] ||
          hit_count == HIT_COUNT_W'(HIT_BLOCK_MAX)) begin
        flush_data[32*entry+:32] = hit_buffer[{flush_word, 2'(entry)}];
      end
    end
  end

endmodule
