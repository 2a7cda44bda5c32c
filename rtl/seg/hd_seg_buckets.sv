// =============================================================================
// hd_seg_buckets.sv: holders by exact chunk count and victim choice
// =============================================================================

// Every holder outside an eviction sits in the list of its chunk count, with
// a head RAM per count, prev and next links per holder, and a two-level
// non-empty bitmap over the counts. A move is an unlink pass and a link pass,
// and a victim is a head read and an unlink of the head of the highest
// non-empty count. A pass reads its RAMs in one cycle and writes at most once
// to each in the next, and the writes of the pass before are forwarded.
//
// The prev link of a list head is never read, because a holder is found to be
// the head by comparing it with the head RAM. Neither RAM is swept at reset,
// because the bitmap says which heads are valid and a link is read only for
// a holder in a list.
module hd_seg_buckets
  import hd_pkg::*;
  import hd_seg_pkg::*;
#(
    parameter int HOLDER_BITS = HOLDER_W
) (
    input  logic                     clk,
    input  logic                     rst_n,
    output logic                     ready,
    // Moves
    input  logic                     move_valid,
    output logic                     move_ready,
    input  seg_move_t                move,
    output logic      [         4:0] move_count,
    // Victims
    input  logic                     take_request,
    input  logic      [ EVICT_W-1:0] take_tag,
    output logic                     take_valid,
    output logic      [ EVICT_W-1:0] take_done_tag,
    output logic      [HOLDER_W-1:0] take_holder,
    output logic      [  HOLDER_BUCKET_W:0] take_chunks,
    output logic                     any_holder,
    output logic      [  HOLDER_BUCKET_W:0] largest_chunks
);

  localparam int WORDS = HOLDER_BUCKETS / WORD_BITS;
  localparam int WORD_W = $clog2(WORDS);
  localparam int BIT_W = $clog2(WORD_BITS);
  localparam int HOLDER_COUNT = 1 << HOLDER_BITS;
  localparam int MOVE_DEPTH = 16;
  localparam int MOVE_COUNT_W = $clog2(MOVE_DEPTH + 1);
  localparam int SOURCES = 4;

  typedef logic [HOLDER_BITS-1:0] holder_t;

  typedef struct packed {
    logic    valid;
    holder_t holder;
  } link_t;

  typedef enum logic [1:0] {
    PASS_UNLINK = 2'd0,
    PASS_LINK   = 2'd1,
    PASS_HEAD   = 2'd2
  } pass_e;

  // Count whose bitmap word a pass reads
  typedef enum logic [1:0] {
    SOURCE_NEW  = 2'd0,
    SOURCE_OLD  = 2'd1,
    SOURCE_TOP  = 2'd2,
    SOURCE_TAKE = 2'd3
  } source_e;

  typedef enum logic [1:0] {
    TAKE_IDLE   = 2'd0,
    TAKE_HEAD   = 2'd1,
    TAKE_UNLINK = 2'd2,
    TAKE_DONE   = 2'd3
  } take_e;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready <= 1'b0;
    end else begin
      ready <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Move queue
  // ---------------------------------------------------------------------------

  logic                    head_valid;
  logic                    head_pop;
  seg_move_t               head;
  logic [MOVE_COUNT_W-1:0] queue_count;

  hd_fifo #(
      .WIDTH($bits(seg_move_t)),
      .DEPTH(MOVE_DEPTH)
  ) u_moves (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (move_valid),
      .in_ready (move_ready),
      .in_data  (move),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (queue_count)
  );

  assign move_count = 5'(queue_count);

  // ---------------------------------------------------------------------------
  // Holders out of the lists for an eviction
  // ---------------------------------------------------------------------------

  // A taken holder keeps its place here until its mark, or its release,
  // comes through the move queue. Moves of its old count in between are
  // dropped, because the holder is in no list.
  logic    [EVICTIONS-1:0] taken_valid;
  holder_t [EVICTIONS-1:0] taken_holder;
  logic    [EVICTIONS-1:0] taken_match;
  logic    [  EVICT_W-1:0] taken_index;
  logic                    taken_hit;

  for (genvar tag = 0; tag < EVICTIONS; tag++) begin : g_taken
    assign taken_match[tag] = taken_valid[tag] &&
        taken_holder[tag] == head.holder[HOLDER_BITS-1:0];
  end

  hd_prio_enc #(
      .N(EVICTIONS)
  ) u_taken (
      .request(taken_match),
      .index  (taken_index),
      .found  (taken_hit)
  );

  // ---------------------------------------------------------------------------
  // Pass issue
  // ---------------------------------------------------------------------------

  logic                        issue;
  pass_e                       issue_kind;
  holder_t                     issue_holder;
  logic         [HOLDER_BUCKET_W-1:0] issue_bucket;
  logic                        issue_take;
  source_e                     issue_source;
  logic                        head_unlinked;
  logic                        do_unlink;
  logic                        do_link;
  logic                        drop_taken;
  logic                        moves_allowed;

  take_e                       take_state;
  logic         [ EVICT_W-1:0] take_tag_held;
  logic         [HOLDER_BUCKET_W-1:0] take_bucket;
  holder_t                     victim;
  logic                        take_start;
  logic         [MOVE_COUNT_W-1:0] ahead;
  logic                        want_seen;
  logic         [         1:0] quiet;
  logic                        top_any;
  logic         [HOLDER_BUCKET_W-1:0] top_bucket;

  assign do_unlink = head.old_valid && !taken_hit;
  assign do_link = head.new_valid && !(taken_hit && head.old_valid);
  assign drop_taken = taken_hit && (!head.old_valid || !head.new_valid);

  // A wanted victim waits only for the moves that were queued when it was
  // wanted, and for the link of a move it meets half done, then holds
  // further moves off until it is out of its list.
  assign moves_allowed = ready && take_state == TAKE_IDLE &&
      !(take_request && ahead == '0 && !head_unlinked);
  assign take_start = ready && take_state == TAKE_IDLE && take_request && ahead == '0 &&
      !head_unlinked && quiet == 2'd2 && top_any;

  always_comb begin
    issue        = 1'b0;
    issue_kind   = PASS_LINK;
    issue_holder = head.holder[HOLDER_BITS-1:0];
    issue_bucket = head.new_bucket;
    issue_source = SOURCE_NEW;
    issue_take   = 1'b0;
    head_pop     = 1'b0;
    if (take_start) begin
      issue        = 1'b1;
      issue_kind   = PASS_HEAD;
      issue_bucket = top_bucket;
      issue_source = SOURCE_TOP;
    end else if (take_state == TAKE_UNLINK) begin
      issue        = 1'b1;
      issue_kind   = PASS_UNLINK;
      issue_holder = victim;
      issue_bucket = take_bucket;
      issue_source = SOURCE_TAKE;
      issue_take   = 1'b1;
    end else if (head_valid && moves_allowed) begin
      if (do_unlink && !head_unlinked) begin
        issue        = 1'b1;
        issue_kind   = PASS_UNLINK;
        issue_bucket = head.old_bucket;
        issue_source = SOURCE_OLD;
        head_pop     = !do_link;
      end else begin
        issue    = do_link;
        head_pop = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_unlinked <= 1'b0;
    end else if (head_pop) begin
      head_unlinked <= 1'b0;
    end else if (issue && issue_kind == PASS_UNLINK && !issue_take) begin
      head_unlinked <= 1'b1;
    end
  end

  // Moves still to apply before the next victim
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      want_seen <= 1'b0;
      ahead     <= '0;
    end else begin
      want_seen <= take_request;
      if ((take_request && !want_seen) || take_state == TAKE_DONE) begin
        ahead <= queue_count;
      end else if (head_pop && ahead != '0) begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Victim sequence
  // ---------------------------------------------------------------------------

  logic                b_valid;
  pass_e               b_kind;
  holder_t             b_holder;
  logic [HOLDER_BUCKET_W-1:0] b_bucket;
  logic                b_take;
  logic [WORD_BITS-1:0] b_word;
  holder_t             head_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_state <= TAKE_IDLE;
    end else begin
      case (take_state)
        TAKE_IDLE:   if (take_start) take_state <= TAKE_HEAD;
        TAKE_HEAD:   take_state <= TAKE_UNLINK;
        TAKE_UNLINK: take_state <= TAKE_DONE;
        default:     take_state <= TAKE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (take_start) begin
      take_tag_held <= take_tag;
      take_bucket   <= top_bucket;
    end
    if (take_state == TAKE_HEAD) begin
      victim <= head_data;
    end
  end

  // The unlink of a victim is in stage B while the sequence is in TAKE_DONE
  assign take_valid = b_valid && b_take;
  assign take_done_tag = take_tag_held;
  assign take_holder = HOLDER_W'(b_holder);
  assign take_chunks = (HOLDER_BUCKET_W + 1)'(b_bucket) + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_valid <= '0;
    end else begin
      if (head_pop && drop_taken) begin
        taken_valid[taken_index] <= 1'b0;
      end
      if (take_valid) begin
        taken_valid[take_tag_held] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_valid) begin
      taken_holder[take_tag_held] <= b_holder;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B: RAM data, forwarding and writes
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= issue;
    end
  end

  // The bitmap word of the pass's count is read with its RAMs, with the
  // change of the pass in stage B forwarded, and its bit is taken in stage B
  logic [WORD_BITS-1:0] issue_word;

  always_ff @(posedge clk) begin
    if (issue) begin
      b_kind     <= issue_kind;
      b_holder   <= issue_holder;
      b_bucket   <= issue_bucket;
      b_take     <= issue_take;
      b_word     <= issue_word;
    end
  end

  // Head RAM
  logic                head_write;
  logic [HOLDER_BUCKET_W-1:0] head_write_address;
  holder_t             head_write_data;
  holder_t             head_read_data;
  logic                head_last_valid;
  logic [HOLDER_BUCKET_W-1:0] head_last_address;
  holder_t             head_last_data;

  hd_ram_1r1w #(
      .WIDTH(HOLDER_BITS),
      .DEPTH(HOLDER_BUCKETS)
  ) u_heads (
      .clk          (clk),
      .write_enable (head_write),
      .write_address(head_write_address),
      .write_data   (head_write_data),
      .read_enable  (issue),
      .read_address (issue_bucket),
      .read_data    (head_read_data)
  );

  // Prev links
  logic    prev_write;
  holder_t prev_write_address;
  holder_t prev_write_data;
  holder_t prev_read_data;
  logic    prev_last_valid;
  holder_t prev_last_address;
  holder_t prev_last_data;

  hd_ram_1r1w #(
      .WIDTH(HOLDER_BITS),
      .DEPTH(HOLDER_COUNT)
  ) u_prev (
      .clk          (clk),
      .write_enable (prev_write),
      .write_address(prev_write_address),
      .write_data   (prev_write_data),
      .read_enable  (issue),
      .read_address (issue_holder),
      .read_data    (prev_read_data)
  );

  // Next links
  logic    next_write;
  holder_t next_write_address;
  link_t   next_write_data;
  link_t   next_read_data;
  logic    next_last_valid;
  holder_t next_last_address;
  link_t   next_last_data;

  hd_ram_1r1w #(
      .WIDTH($bits(link_t)),
      .DEPTH(HOLDER_COUNT)
  ) u_next (
      .clk          (clk),
      .write_enable (next_write),
      .write_address(next_write_address),
      .write_data   (next_write_data),
      .read_enable  (issue),
      .read_address (issue_holder),
      .read_data    (next_read_data)
  );

  // Values as written by the pass before
  holder_t prev_data;
  link_t   next_data;

  assign head_data = (head_last_valid && head_last_address == b_bucket) ? head_last_data :
      head_read_data;
  assign prev_data = (prev_last_valid && prev_last_address == b_holder) ? prev_last_data :
      prev_read_data;
  assign next_data = (next_last_valid && next_last_address == b_holder) ? next_last_data :
      next_read_data;

  // Non-empty bitmap
  logic [WORDS-1:0][WORD_BITS-1:0] bitmap;
  logic [WORDS-1:0]                summary;
  logic                            occupied;
  logic                            is_head;
  logic                            bitmap_write;
  logic                            bitmap_value;
  logic [WORD_BITS-1:0]            word_after;

  assign occupied = b_word[b_bucket[BIT_W-1:0]];

  // The word of each count that a pass can take is read before the pass is
  // chosen, so the choice selects a word and not a bitmap address
  logic [SOURCES-1:0][   WORD_W-1:0] source_index;
  logic [SOURCES-1:0][WORD_BITS-1:0] source_word;

  assign source_index[SOURCE_NEW]  = head.new_bucket[HOLDER_BUCKET_W-1:BIT_W];
  assign source_index[SOURCE_OLD]  = head.old_bucket[HOLDER_BUCKET_W-1:BIT_W];
  assign source_index[SOURCE_TOP]  = top_bucket[HOLDER_BUCKET_W-1:BIT_W];
  assign source_index[SOURCE_TAKE] = take_bucket[HOLDER_BUCKET_W-1:BIT_W];

  for (genvar source = 0; source < SOURCES; source++) begin : g_source_word
    assign source_word[source] =
        (bitmap_write && b_bucket[HOLDER_BUCKET_W-1:BIT_W] == source_index[source]) ?
        word_after : bitmap[source_index[source]];
  end

  assign issue_word = source_word[issue_source];
  assign is_head = head_data == b_holder;

  always_comb begin
    head_write         = 1'b0;
    head_write_address = b_bucket;
    head_write_data    = b_holder;
    prev_write         = 1'b0;
    prev_write_address = next_data.holder;
    prev_write_data    = prev_data;
    next_write         = 1'b0;
    next_write_address = prev_data;
    next_write_data    = next_data;
    bitmap_write       = 1'b0;
    bitmap_value       = 1'b0;
    if (b_valid && b_kind == PASS_UNLINK) begin
      if (is_head) begin
        head_write      = next_data.valid;
        head_write_data = next_data.holder;
        bitmap_write    = !next_data.valid;
      end else begin
        next_write = 1'b1;
        prev_write = next_data.valid;
      end
    end else if (b_valid && b_kind == PASS_LINK) begin
      head_write         = 1'b1;
      prev_write         = occupied;
      prev_write_address = head_data;
      prev_write_data    = b_holder;
      next_write         = 1'b1;
      next_write_address = b_holder;
      next_write_data    = '{valid: occupied, holder: head_data};
      bitmap_write       = 1'b1;
      bitmap_value       = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_last_valid <= 1'b0;
      prev_last_valid <= 1'b0;
      next_last_valid <= 1'b0;
    end else begin
      head_last_valid <= head_write;
      prev_last_valid <= prev_write;
      next_last_valid <= next_write;
    end
  end

  always_ff @(posedge clk) begin
    head_last_address <= head_write_address;
    head_last_data    <= head_write_data;
    prev_last_address <= prev_write_address;
    prev_last_data    <= prev_write_data;
    next_last_address <= next_write_address;
    next_last_data    <= next_write_data;
  end

  always_comb begin
    word_after = bitmap[b_bucket[HOLDER_BUCKET_W-1:BIT_W]];
    word_after[b_bucket[BIT_W-1:0]] = bitmap_value;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bitmap  <= '0;
      summary <= '0;
    end else if (bitmap_write) begin
      bitmap[b_bucket[HOLDER_BUCKET_W-1:BIT_W]] <= word_after;
      summary[b_bucket[HOLDER_BUCKET_W-1:BIT_W]] <= word_after != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Highest non-empty count
  // ---------------------------------------------------------------------------

  // Two registered levels: the summary picks a word, then the word a bit.
  // A victim is taken only after two cycles without a pass, when both
  // levels show the bitmap as it stands.
  logic [    WORDS-1:0] summary_reversed;
  logic [   WORD_W-1:0] word_pick;
  logic                 word_found;
  logic [   WORD_W-1:0] top_word;
  logic                 top_word_found;
  logic [WORD_BITS-1:0] word_reversed;
  logic [    BIT_W-1:0] bit_pick;
  logic                 bit_found;
  logic [   WORD_W-1:0] top_bucket_word;
  logic [    BIT_W-1:0] top_bucket_bit;

  for (genvar index = 0; index < WORDS; index++) begin : g_summary
    assign summary_reversed[index] = summary[WORDS-1-index];
  end

  hd_prio_enc #(
      .N(WORDS)
  ) u_word_pick (
      .request(summary_reversed),
      .index  (word_pick),
      .found  (word_found)
  );

  for (genvar index = 0; index < WORD_BITS; index++) begin : g_word
    assign word_reversed[index] = bitmap[top_word][WORD_BITS-1-index];
  end

  hd_prio_enc #(
      .N(WORD_BITS)
  ) u_bit_pick (
      .request(word_reversed),
      .index  (bit_pick),
      .found  (bit_found)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      top_word_found <= 1'b0;
      top_any        <= 1'b0;
      quiet          <= '0;
    end else begin
      top_word_found <= word_found;
      top_any        <= top_word_found && bit_found;
      quiet          <= b_valid ? 2'd0 : ((quiet == 2'd2) ? 2'd2 : quiet + 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    top_word        <= WORD_W'(WORDS - 1) - word_pick;
    top_bucket_word <= top_word;
    top_bucket_bit  <= BIT_W'(WORD_BITS - 1) - bit_pick;
  end

  assign top_bucket = {top_bucket_word, top_bucket_bit};
  assign any_holder = top_any;
  assign largest_chunks = (HOLDER_BUCKET_W + 1)'(top_bucket) + 1'b1;

endmodule
