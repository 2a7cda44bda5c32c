// =============================================================================
// hd_egress.sv: release merge, frame read, transmit and page free
// =============================================================================

// Releases are taken round robin from the three inputs, one frame at a time,
// and keep their order within each input. A dropped frame goes straight to the
// free queue. Any other frame has its descriptor fetched ahead into the frame
// queue, then its beats are requested one per cycle, following the chain: the
// first beat of a page carries the next page in its response, which is used
// in the same cycle when it arrives just in time. Requests are issued only
// against room in the beat queue and the free queue, so the always-accepted
// responses never overflow. Pages are freed once a frame's last beat is read.
module hd_egress
  import hd_pkg::*;
#(
    parameter int FRAME_DEPTH = 8,
    parameter int BEAT_DEPTH  = 8,
    parameter int DONE_DEPTH  = 8,
    parameter int DROP_DEPTH  = 4
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
           hd_release_if.dst                     rel_bind,
           hd_release_if.dst                     rel_bypass,
           hd_release_if.dst                     rel_drop,
           hd_desc_rd_if.client                  desc_rd,
           hd_frame_rd_if.client                 frame_rd,
           hd_page_free_if.src                   page_free,
    output logic                                 tx_tvalid,
    input  logic                                 tx_tready,
    output logic                 [   DATA_W-1:0] tx_tdata,
    output logic                 [   KEEP_W-1:0] tx_tkeep,
    output logic                                 tx_tlast,
    output logic                 [TX_USER_W-1:0] tx_tuser,
    output logic                                 stat_tx_frame,
    output logic                 [    LEN_W-1:0] stat_tx_bytes,
    output logic                                 stat_drop_frame,
    output logic                                 stat_mirror_frame
);

  localparam int INPUTS = 3;
  localparam int INPUT_W = $clog2(INPUTS);
  localparam int BEATS_W = LEN_W - $clog2(BEAT_BYTES) + 1;
  localparam int FRAME_COUNT_W = $clog2(FRAME_DEPTH + 1);
  localparam int BEAT_COUNT_W = $clog2(BEAT_DEPTH + 1);
  localparam int DONE_COUNT_W = $clog2(DONE_DEPTH + 1);
  localparam int DROP_COUNT_W = $clog2(DROP_DEPTH + 1);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS_PER_PAGE - 1);

  typedef struct packed {
    logic [HANDLE_W-1:0] handle;
    logic                mirror;
    logic                strip;
  } pending_t;

  typedef struct packed {
    logic             strip;
    logic             ipv6;
    logic [7:0]       offset;
    logic [LEN_W-1:0] payload;
  } strip_t;

  typedef struct packed {
    logic [HANDLE_W-1:0] handle;
    logic                mirror;
    logic [TIME_W-1:0]   timestamp;
    logic [LEN_W-1:0]    frame_len;
    logic [BEATS_W-1:0]  beats;
    strip_t              strip;
  } frame_t;

  // The response to a link beat names the next page of its frame
  typedef struct packed {
    logic                link;
    logic                last;
    logic [HANDLE_W-1:0] handle;
    logic                mirror;
    logic [TIME_W-1:0]   timestamp;
    logic [LEN_W-1:0]    frame_len;
    logic [BEATS_W-1:0]  index;
    strip_t              strip;
  } beat_tag_t;

  typedef struct packed {
    logic [DATA_W-1:0]    data;
    logic [KEEP_W-1:0]    keep;
    logic                 last;
    logic [TX_USER_W-1:0] user;
    logic [LEN_W-1:0]     frame_len;
    logic [BEATS_W-1:0]   index;
    strip_t               strip;
  } tx_beat_t;

  // ---------------------------------------------------------------------------
  // Release selection
  // ---------------------------------------------------------------------------

  logic        [ INPUTS-1:0] rel_valid;
  logic        [ INPUTS-1:0] rel_ready;
  hd_release_t [ INPUTS-1:0] rel_data;
  logic        [ INPUTS-1:0] rel_grant;
  // The index is not needed beside the one-hot grant
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [INPUT_W-1:0] rel_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      rel_any;
  hd_release_t               rel_chosen;

  assign rel_valid = {rel_drop.valid, rel_bypass.valid, rel_bind.valid};
  assign rel_data = {rel_drop.rel, rel_bypass.rel, rel_bind.rel};
  assign rel_bind.ready = rel_ready[0];
  assign rel_bypass.ready = rel_ready[1];
  assign rel_drop.ready = rel_ready[2];

  logic        sel_valid;
  hd_release_t sel_rel;
  logic        sel_drop;
  logic        sel_fire;
  logic        sel_open;
  logic        desc_credit;
  logic        desc_issue;
  logic        drop_room;
  logic        drop_push;

  hd_arb_rr #(
      .N(INPUTS)
  ) u_release_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (rel_valid),
      .advance    (sel_open && rel_any),
      .grant      (rel_grant),
      .grant_index(rel_index),
      .grant_valid(rel_any)
  );

  assign sel_drop = sel_rel.verdict == VERDICT_DROP;
  assign desc_rd.req_valid = rst_n && sel_valid && !sel_drop && desc_credit;
  assign desc_rd.req_handle = sel_rel.handle;
  assign desc_issue = desc_rd.req_valid && desc_rd.req_ready;
  assign drop_push = sel_valid && sel_drop && drop_room;
  assign sel_fire = desc_issue || drop_push;
  assign sel_open = rst_n && (!sel_valid || sel_fire);
  assign rel_ready = sel_open ? rel_grant : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_valid <= 1'b0;
    end else if (sel_open) begin
      sel_valid <= rel_any;
    end
  end

  always_comb begin
    rel_chosen = '0;
    for (int input_index = 0; input_index < INPUTS; input_index++) begin
      rel_chosen |= rel_grant[input_index] ? rel_data[input_index] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (sel_open && rel_any) begin
      sel_rel <= rel_chosen;
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor fetch
  // ---------------------------------------------------------------------------

  // Read by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         pending_valid;
  logic                         pending_room;
  logic                         frame_room;
  /* verilator lint_on UNUSEDSIGNAL */
  pending_t                     pending_in;
  pending_t                     pending_out;
  logic     [FRAME_COUNT_W-1:0] pending_count;
  logic     [FRAME_COUNT_W-1:0] frame_count;
  frame_t                       frame_in;
  frame_t                       frame_out;
  logic                         frame_valid;
  logic                         frame_pop;
  logic     [      BEATS_W-1:0] frame_beats;

  // A descriptor is asked for only when the frame queue can take its answer
  assign desc_credit = (FRAME_COUNT_W + 1)'(pending_count) + (FRAME_COUNT_W + 1)'(frame_count) <
      (FRAME_COUNT_W + 1)'(FRAME_DEPTH);

  assign pending_in = '{
          handle: sel_rel.handle,
          mirror: sel_rel.verdict == VERDICT_MIRROR,
          strip: sel_rel.strip
      };

  hd_fifo #(
      .WIDTH($bits(pending_t)),
      .DEPTH(FRAME_DEPTH)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (desc_issue),
      .in_ready (pending_room),
      .in_data  (pending_in),
      .out_valid(pending_valid),
      .out_ready(desc_rd.rsp_valid),
      .out_data (pending_out),
      .count    (pending_count)
  );

  localparam int BYTE_W = $clog2(BEAT_BYTES);

  assign frame_beats = BEATS_W'(desc_rd.rsp_desc.frame_len[LEN_W-1:BYTE_W]) +
      BEATS_W'(desc_rd.rsp_desc.frame_len[BYTE_W-1:0] != '0);
  assign frame_in = '{
          handle: pending_out.handle,
          mirror: pending_out.mirror,
          timestamp: desc_rd.rsp_desc.timestamp,
          frame_len: desc_rd.rsp_desc.frame_len,
          beats: frame_beats,
          strip: '{
              strip: pending_out.strip && desc_rd.rsp_desc.is_tcp,
              ipv6: desc_rd.rsp_desc.is_ipv6,
              offset: desc_rd.rsp_desc.payload_offset,
              payload: desc_rd.rsp_desc.payload_len
          }
      };

  hd_fifo #(
      .WIDTH($bits(frame_t)),
      .DEPTH(FRAME_DEPTH)
  ) u_frames (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (desc_rd.rsp_valid),
      .in_ready (frame_room),
      .in_data  (frame_in),
      .out_valid(frame_valid),
      .out_ready(frame_pop),
      .out_data (frame_out),
      .count    (frame_count)
  );

  // ---------------------------------------------------------------------------
  // Beat requests
  // ---------------------------------------------------------------------------

  logic                         cursor_valid;
  logic                         cursor_known;
  logic      [      PAGE_W-1:0] cursor_page;
  logic      [      BEAT_W-1:0] cursor_beat;
  logic      [     BEATS_W-1:0] cursor_left;
  frame_t                       cursor_frame;
  logic                         link_valid;
  logic      [      PAGE_W-1:0] link_page;
  logic                         link_now;
  logic                         link_used;

  logic                         source_valid;
  logic      [      PAGE_W-1:0] source_page;
  logic      [      BEAT_W-1:0] source_beat;
  logic      [     BEATS_W-1:0] source_left;
  frame_t                       source_frame;
  logic                         source_last;

  logic                         request_held;
  beat_tag_t                    request_tag;
  logic                         request_fire;
  logic                         load;
  logic      [BEAT_COUNT_W-1:0] inflight;
  logic      [BEAT_COUNT_W-1:0] beat_count;
  logic      [DONE_COUNT_W-1:0] done_inflight;
  logic      [DONE_COUNT_W-1:0] done_count;
  logic                         beat_credit;
  logic                         done_credit;
  beat_tag_t                    tag_out;

  assign link_now = frame_rd.rsp_valid && tag_out.link;

  // The next beat: from the frame in progress, or the first of the next frame
  always_comb begin
    if (cursor_valid) begin
      source_valid = cursor_known || link_valid || link_now;
      source_page  = cursor_known ? cursor_page : (link_valid ? link_page : frame_rd.rsp_next_page);
      source_beat  = cursor_beat;
      source_left  = cursor_left;
      source_frame = cursor_frame;
    end else begin
      source_valid = frame_valid;
      source_page  = frame_out.handle[PAGE_W-1:0];
      source_beat  = '0;
      source_left  = frame_out.beats;
      source_frame = frame_out;
    end
  end

  assign source_last = source_left == BEATS_W'(1);
  assign beat_credit = (BEAT_COUNT_W + 1)'(inflight) + (BEAT_COUNT_W + 1)'(beat_count) <
      (BEAT_COUNT_W + 1)'(BEAT_DEPTH);
  assign done_credit = !source_last || ((DONE_COUNT_W + 1)'(done_inflight) +
      (DONE_COUNT_W + 1)'(done_count) < (DONE_COUNT_W + 1)'(DONE_DEPTH));

  assign frame_rd.req_valid = rst_n && request_held;
  assign request_fire = frame_rd.req_valid && frame_rd.req_ready;
  assign load = rst_n && (!request_held || request_fire) && source_valid && beat_credit &&
      done_credit;
  assign frame_pop = load && !cursor_valid;
  assign link_used = load && cursor_valid && !cursor_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_held  <= 1'b0;
      cursor_valid  <= 1'b0;
      cursor_known  <= 1'b0;
      link_valid    <= 1'b0;
      inflight      <= '0;
      done_inflight <= '0;
    end else begin
      if (load) begin
        request_held <= 1'b1;
        cursor_valid <= !source_last;
        cursor_known <= source_beat != LAST_BEAT;
      end else if (request_fire) begin
        request_held <= 1'b0;
      end
      if (link_used) begin
        link_valid <= 1'b0;
      end else if (link_now) begin
        link_valid <= 1'b1;
      end
      inflight <= inflight + BEAT_COUNT_W'(load) - BEAT_COUNT_W'(frame_rd.rsp_valid);
      done_inflight <= done_inflight + DONE_COUNT_W'(load && source_last) -
          DONE_COUNT_W'(frame_rd.rsp_valid && tag_out.last);
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      frame_rd.req_page <= source_page;
      frame_rd.req_beat <= source_beat;
      request_tag <= '{
          link: source_beat == '0 && source_left > BEATS_W'(BEATS_PER_PAGE),
          last: source_last,
          handle: source_frame.handle,
          mirror: source_frame.mirror,
          timestamp: source_frame.timestamp,
          frame_len: source_frame.frame_len,
          index: source_frame.beats - source_left,
          strip: source_frame.strip
      };
      cursor_page <= source_page;
      cursor_beat <= source_beat + 1'b1;
      cursor_left <= source_left - 1'b1;
      cursor_frame <= source_frame;
    end
    if (link_now) begin
      link_page <= frame_rd.rsp_next_page;
    end
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  // Read by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        tag_room;
  logic                        tag_valid;
  logic     [BEAT_COUNT_W-1:0] tag_count;
  logic                        beat_room;
  logic                        done_room;
  /* verilator lint_on UNUSEDSIGNAL */
  tx_beat_t                    beat_in;
  tx_beat_t                    beat_out;
  logic                        beat_valid;
  logic     [      KEEP_W-1:0] last_keep;

  hd_fifo #(
      .WIDTH($bits(beat_tag_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (request_fire),
      .in_ready (tag_room),
      .in_data  (request_tag),
      .out_valid(tag_valid),
      .out_ready(frame_rd.rsp_valid),
      .out_data (tag_out),
      .count    (tag_count)
  );

  // Byte enables of a last beat, from the low bits of the frame length
  always_comb begin
    for (int lane = 0; lane < KEEP_W; lane++) begin
      last_keep[lane] = (tag_out.frame_len[BYTE_W-1:0] == '0) ||
          (lane < int'(tag_out.frame_len[BYTE_W-1:0]));
    end
  end

  assign beat_in = '{
          data: frame_rd.rsp_data,
          keep: tag_out.last ? last_keep : '1,
          last: tag_out.last,
          user: {tag_out.mirror, tag_out.timestamp},
          frame_len: tag_out.frame_len,
          index: tag_out.index,
          strip: tag_out.strip
      };

  logic             beat_pop;
  logic [LEN_W-1:0] tx_frame_len;

  hd_fifo #(
      .WIDTH($bits(tx_beat_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (frame_rd.rsp_valid),
      .in_ready (beat_room),
      .in_data  (beat_in),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data (beat_out),
      .count    (beat_count)
  );

  // ---------------------------------------------------------------------------
  // Payload removal
  // ---------------------------------------------------------------------------

  hd_egress_strip #(
      .BEATS_W(BEATS_W)
  ) u_strip (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (beat_valid),
      .in_ready         (beat_pop),
      .in_data          (beat_out.data),
      .in_keep          (beat_out.keep),
      .in_last          (beat_out.last),
      .in_user          (beat_out.user),
      .in_frame_len     (beat_out.frame_len),
      .in_strip         (beat_out.strip.strip),
      .in_index         (beat_out.index),
      .in_ipv6          (beat_out.strip.ipv6),
      .in_payload_offset(beat_out.strip.offset),
      .in_payload_len   (beat_out.strip.payload),
      .tx_tvalid        (tx_tvalid),
      .tx_tready        (tx_tready),
      .tx_tdata         (tx_tdata),
      .tx_tkeep         (tx_tkeep),
      .tx_tlast         (tx_tlast),
      .tx_tuser         (tx_tuser),
      .tx_frame_len     (tx_frame_len)
  );

  // ---------------------------------------------------------------------------
  // Page free
  // ---------------------------------------------------------------------------

  logic                    done_valid;
  logic                    done_pop;
  logic [    HANDLE_W-1:0] done_handle;
  logic                    drop_valid;
  logic                    drop_pop;
  logic [    HANDLE_W-1:0] drop_handle;
  // Read by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DROP_COUNT_W-1:0] drop_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [             1:0] free_grant;
  logic                    free_index;
  logic                    free_any;
  logic                    free_room;
  logic                    free_held;

  hd_fifo #(
      .WIDTH(HANDLE_W),
      .DEPTH(DONE_DEPTH)
  ) u_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (frame_rd.rsp_valid && tag_out.last),
      .in_ready (done_room),
      .in_data  (tag_out.handle),
      .out_valid(done_valid),
      .out_ready(done_pop),
      .out_data (done_handle),
      .count    (done_count)
  );

  hd_fifo #(
      .WIDTH(HANDLE_W),
      .DEPTH(DROP_DEPTH)
  ) u_drops (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sel_valid && sel_drop),
      .in_ready (drop_room),
      .in_data  (sel_rel.handle),
      .out_valid(drop_valid),
      .out_ready(drop_pop),
      .out_data (drop_handle),
      .count    (drop_count)
  );

  hd_arb_rr #(
      .N(2)
  ) u_free_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    ({drop_valid, done_valid}),
      .advance    (free_room && free_any),
      .grant      (free_grant),
      .grant_index(free_index),
      .grant_valid(free_any)
  );

  assign done_pop = free_grant[0] && free_room;
  assign drop_pop = free_grant[1] && free_room;

  hd_reg_slice #(
      .WIDTH(HANDLE_W)
  ) u_free_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_any),
      .in_ready (free_room),
      .in_data  (free_index ? drop_handle : done_handle),
      .out_valid(free_held),
      .out_ready(page_free.ready),
      .out_data (page_free.handle)
  );

  assign page_free.valid = rst_n && free_held;

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------

  logic tx_end;

  assign tx_end = tx_tvalid && tx_tready && tx_tlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_tx_frame     <= 1'b0;
      stat_mirror_frame <= 1'b0;
      stat_drop_frame   <= 1'b0;
    end else begin
      stat_tx_frame     <= tx_end;
      stat_mirror_frame <= tx_end && tx_tuser[TX_USER_W-1];
      stat_drop_frame   <= drop_push;
    end
  end

  always_ff @(posedge clk) begin
    if (tx_end) begin
      stat_tx_bytes <= tx_frame_len;
    end
  end

endmodule
