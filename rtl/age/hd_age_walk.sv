// =============================================================================
// hd_age_walk.sv: concurrent walks of fired tick lists
// =============================================================================

// A chain of blocks has its links known only once each block is read, so one
// walk takes a memory latency per block. A fired tick starts one walk for each
// of its two chains, up to WALKS chains are walked at once to keep the wheel
// on time, and their blocks land in one line queue whose room is reserved
// when each read goes out. A read that fails is issued again, up to three
// times, and a block that stays unreadable ends its walk with the count of
// the entries left in the chain.
//
// The entries of a fired tick's tail block come with the detach and wait in
// one tail register, which the entry queue serves ahead of the block lines.
// Every block in memory is full, because a tail block is written only when
// its seventh entry arrives.
module hd_age_walk
  import hd_pkg::*;
#(
    parameter int WALKS = 8,
    localparam int WALK_W = $clog2(WALKS),
    localparam int ENTRY_Q = 16,
    localparam int COUNT_W = $clog2(ENTRY_Q + 1),
    localparam int CHAIN_W = TIMER_BLOCK_W + 3,
    localparam int TAIL_WORDS = TIMER_BLOCK_ENTRIES - 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic clearing,

    // Detached lists
    input  logic                                                start,
    input  logic            [           1:0]                    start_valid,
    input  logic            [           1:0][TIMER_BLOCK_W-1:0] start_block,
    input  logic            [           1:0][      CHAIN_W-1:0] start_count,
    input  logic            [           2:0]                    start_tail_fill,
    input  hd_timer_entry_t [TAIL_WORDS-1:0]                    start_tail,
    output logic                                                room,

    // Next block of each walk, and whether a write of it is still queued
    output logic [WALKS-1:0][TIMER_BLOCK_W-1:0] block_out,
    input  logic [WALKS-1:0]                    blocked,

    // Block reads
    output logic                     read_valid,
    input  logic                     read_ready,
    output logic [TIMER_BLOCK_W-1:0] read_block,
    output logic [       WALK_W-1:0] read_walk,
    input  logic                     rsp_valid,
    input  logic [       WALK_W-1:0] rsp_walk,
    input  logic                     rsp_error,
    input  logic [       LINE_W-1:0] rsp_data,
    output logic                     discarding,

    // Freed blocks
    output logic                     free_valid,
    output logic [TIMER_BLOCK_W-1:0] free_block,
    input  logic                     free_done,

    // Entries of fired ticks
    output logic                          entry_valid,
    input  logic                          entry_ready,
    output hd_timer_entry_t               entry,
    output logic            [COUNT_W-1:0] entry_count,

    // Walks in progress, and the tail register in the top bit
    output logic [WALKS:0] walking,

    // Walks given up on an unreadable block
    output logic               lost_valid,
    output logic [CHAIN_W-1:0] lost_count
);

  localparam int TRIES = 4;
  localparam int TRY_W = $clog2(TRIES);

  localparam logic [2:0] FULL = 3'(TIMER_BLOCK_ENTRIES);
  localparam int LINES = WALKS;
  localparam int LINE_COUNT_W = $clog2(LINES + 1);

  typedef struct packed {
    logic [LINE_W-1:0]        data;
    logic [TIMER_BLOCK_W-1:0] block;
    logic [WALK_W-1:0]        walk;
    logic                     last;
  } line_t;

  // ---------------------------------------------------------------------------
  // Walk table
  // ---------------------------------------------------------------------------

  logic [ WALKS-1:0]                    active;
  logic [ WALKS-1:0]                    need;
  logic [ WALKS-1:0]                    pending;
  logic [ WALKS-1:0]                    discard;
  logic [ WALKS-1:0][TIMER_BLOCK_W-1:0] block;
  logic [ WALKS-1:0][      CHAIN_W-1:0] left;
  logic [ WALKS-1:0][        TRY_W-1:0] tries;

  logic                                 free_found;
  logic [WALK_W-1:0]                    free_walk;
  logic                                 second_found;
  logic [WALK_W-1:0]                    second_walk;
  logic [       1:0][       WALK_W-1:0] start_walk;
  logic [       1:0]                    start_chain;

  hd_prio_enc #(
      .N(WALKS)
  ) u_free (
      .request(~(active | pending)),
      .index  (free_walk),
      .found  (free_found)
  );

  hd_prio_enc #(
      .N(WALKS)
  ) u_second (
      .request(~(active | pending) & ~(WALKS'(1) << free_walk)),
      .index  (second_walk),
      .found  (second_found)
  );

  // The first valid chain takes the first free walk
  assign start_walk[0] = free_walk;
  assign start_walk[1] = start_valid[0] ? second_walk : free_walk;
  assign start_chain   = start ? start_valid : 2'b00;

  // A tick fires only with the tail register empty. No other detach is in
  // flight then, so it is still empty when the detach reaches the walks.
  logic tail_valid;

  assign room       = free_found && second_found && !tail_valid;
  assign block_out  = block;
  assign walking    = {tail_valid, active};
  assign discarding = discard != '0;

  // ---------------------------------------------------------------------------
  // Block reads
  // ---------------------------------------------------------------------------

  logic [       WALKS-1:0] read_wanted;
  logic                    pick_found;
  logic [      WALK_W-1:0] pick_walk;
  logic                    issue;
  logic [LINE_COUNT_W-1:0] in_flight;
  logic [LINE_COUNT_W-1:0] line_count;
  logic                    line_room;

  // A block is read only once no write of it is queued, so the read sees the
  // entries appended last
  always_comb begin
    for (int walk = 0; walk < WALKS; walk++) begin
      read_wanted[walk] = need[walk] && !pending[walk] && !blocked[walk];
    end
  end

  hd_prio_enc #(
      .N(WALKS)
  ) u_pick (
      .request(read_wanted),
      .index  (pick_walk),
      .found  (pick_found)
  );

  assign line_room = 32'(in_flight) + 32'(line_count) < LINES;
  assign issue = pick_found && line_room && (!read_valid || read_ready) && !clearing && !clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else if (issue) begin
      read_valid <= 1'b1;
    end else if (read_ready) begin
      read_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      read_block <= block[pick_walk];
      read_walk  <= pick_walk;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + LINE_COUNT_W'(issue) - LINE_COUNT_W'(rsp_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  // The spare bits of a link are not read
  /* verilator lint_off UNUSEDSIGNAL */
  hd_timer_link_t rsp_link;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           rsp_keep;
  logic           rsp_failed;
  logic           rsp_retry;
  logic           rsp_give_up;
  line_t          line_in;

  assign rsp_link    = rsp_data[63:0];
  assign rsp_failed  = rsp_valid && rsp_error && !discard[rsp_walk] && !clearing && !clear;
  assign rsp_keep    = rsp_valid && !rsp_error && !discard[rsp_walk] && !clearing && !clear;
  assign rsp_retry   = rsp_failed && (tries[rsp_walk] != TRY_W'(TRIES - 1));
  assign rsp_give_up = rsp_failed && !rsp_retry;
  assign lost_valid  = rsp_give_up;
  assign lost_count  = left[rsp_walk];

  always_comb begin
    line_in.data  = rsp_data;
    line_in.block = block[rsp_walk];
    line_in.walk  = rsp_walk;
    line_in.last  = !rsp_link.next_valid;
  end

  // ---------------------------------------------------------------------------
  // Walk state
  // ---------------------------------------------------------------------------

  logic  line_valid;
  logic  line_done;
  line_t line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active  <= '0;
      need    <= '0;
      pending <= '0;
      discard <= '0;
    end else begin
      for (int walk = 0; walk < WALKS; walk++) begin
        for (int chain = 0; chain < 2; chain++) begin
          if (start_chain[chain] && start_walk[chain] == WALK_W'(walk)) begin
            active[walk] <= 1'b1;
            need[walk]   <= 1'b1;
          end
        end

        if (issue && pick_walk == WALK_W'(walk)) begin
          need[walk]    <= 1'b0;
          pending[walk] <= 1'b1;
        end

        if (rsp_valid && rsp_walk == WALK_W'(walk)) begin
          pending[walk] <= 1'b0;
          discard[walk] <= 1'b0;
          if ((rsp_keep && rsp_link.next_valid) || rsp_retry) begin
            need[walk] <= 1'b1;
          end
          if (rsp_give_up) begin
            active[walk] <= 1'b0;
          end
        end

        if (line_done && !clearing && line.last && line.walk == WALK_W'(walk)) begin
          active[walk] <= 1'b0;
        end

        // Reads in flight at a clear are waited for and dropped. A response
        // in the clear's own cycle ends its read, so that walk waits for none.
        if (clear) begin
          active[walk]  <= 1'b0;
          need[walk]    <= 1'b0;
          discard[walk] <= pending[walk] && !(rsp_valid && rsp_walk == WALK_W'(walk));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int walk = 0; walk < WALKS; walk++) begin
      if (start_chain[0] && start_walk[0] == WALK_W'(walk)) begin
        block[walk] <= start_block[0];
        left[walk]  <= start_count[0];
        tries[walk] <= '0;
      end else if (start_chain[1] && start_walk[1] == WALK_W'(walk)) begin
        block[walk] <= start_block[1];
        left[walk]  <= start_count[1];
        tries[walk] <= '0;
      end else if (rsp_keep && rsp_walk == WALK_W'(walk)) begin
        block[walk] <= rsp_link.next;
        left[walk]  <= left[walk] - CHAIN_W'(FULL);
        tries[walk] <= '0;
      end else if (rsp_retry && rsp_walk == WALK_W'(walk)) begin
        tries[walk] <= tries[walk] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Line queue
  // ---------------------------------------------------------------------------

  // Room is reserved by line_room, so the queue never refuses a response
  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo_ram #(
      .WIDTH($bits(line_t)),
      .DEPTH(LINES)
  ) u_lines (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .in_valid (rsp_keep),
      .in_ready (),
      .in_data  (line_in),
      .out_valid(line_valid),
      .out_ready(line_done),
      .out_data (line),
      .count    (line_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Tail register
  // ---------------------------------------------------------------------------

  logic                             tail_done;
  logic                             tail_valid_next;
  logic            [           2:0] tail_fill;
  logic            [           2:0] tail_fill_next;
  hd_timer_entry_t [TAIL_WORDS-1:0] tail;

  always_comb begin
    tail_valid_next = tail_valid;
    if (clear) begin
      tail_valid_next = 1'b0;
    end else if (start && start_tail_fill != '0) begin
      tail_valid_next = 1'b1;
    end else if (tail_done) begin
      tail_valid_next = 1'b0;
    end
    tail_fill_next = start ? start_tail_fill : tail_fill;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_valid <= 1'b0;
    end else begin
      tail_valid <= tail_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      tail_fill <= start_tail_fill;
      tail      <= start_tail;
    end
  end

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  // The source is chosen at the first entry of a line or tail and held to
  // its last, so a tail that arrives meanwhile waits for the line to end.
  // Whether the tail is served and whether the next entry is its source's
  // last are registered from the next state, which keeps the word count off
  // the line queue's pop.
  logic            [2:0] line_word;
  logic            [2:0] line_word_next;
  logic                  serving_tail;
  logic                  serving_tail_next;
  logic                  from_tail;
  logic                  from_tail_next;
  logic                  source_last;
  logic                  source_valid;
  logic                  entry_push;
  logic                  entry_room;
  hd_timer_entry_t       tail_entry;
  hd_timer_entry_t       line_entry;

  assign source_valid = from_tail ? tail_valid : line_valid;

  // The last entry of a block line waits for its block to be freed
  assign entry_push = source_valid && !clearing && entry_room && (from_tail || !source_last ||
      free_done);
  assign line_done = line_valid && !from_tail && (clearing || (source_last && free_done &&
      entry_room));
  assign tail_done = tail_valid && from_tail && !clearing && source_last && entry_room;
  assign free_valid = line_valid && !from_tail && source_last && !clearing && entry_room;
  assign free_block = line.block;

  always_comb begin
    line_word_next = line_word;
    if (clear || line_done || tail_done) begin
      line_word_next = 3'd1;
    end else if (entry_push) begin
      line_word_next = line_word + 3'd1;
    end

    serving_tail_next = serving_tail;
    if (clear) begin
      serving_tail_next = 1'b0;
    end else if (entry_push && line_word == 3'd1) begin
      serving_tail_next = from_tail;
    end

    from_tail_next = (line_word_next == 3'd1) ? tail_valid_next : serving_tail_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_word    <= 3'd1;
      serving_tail <= 1'b0;
      from_tail    <= 1'b0;
      source_last  <= 1'b0;
    end else begin
      line_word    <= line_word_next;
      serving_tail <= serving_tail_next;
      from_tail    <= from_tail_next;
      source_last  <= line_word_next == (from_tail_next ? tail_fill_next : FULL);
    end
  end

  // Tail word k holds entry k + 1, and line word k holds entry k
  always_comb begin
    tail_entry = tail[0];
    for (int word = 1; word < TAIL_WORDS; word++) begin
      if (line_word == 3'(word + 1)) begin
        tail_entry = tail[word];
      end
    end
  end

  assign line_entry = from_tail ? tail_entry : line.data[64*line_word+:64];

  hd_fifo #(
      .WIDTH($bits(hd_timer_entry_t)),
      .DEPTH(ENTRY_Q)
  ) u_entries (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .in_valid (entry_push),
      .in_ready (entry_room),
      .in_data  (line_entry),
      .out_valid(entry_valid),
      .out_ready(entry_ready),
      .out_data (entry),
      .count    (entry_count)
  );

endmodule
