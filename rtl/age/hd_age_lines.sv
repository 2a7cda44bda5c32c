// =============================================================================
// hd_age_lines.sv: block write queue merging appends by block
// =============================================================================

// An append to a block that already waits here is merged into that block's
// line under its word strobe, so the appends of one tick leave as few line
// writes. A queue holds at most one line per block, and a walk reads a block
// only while no line of it is queued.
//
// The oldest line is held back for up to HOLD cycles while its block can
// still take entries, because the arms of one tick's visits mostly join one
// later tick. It leaves at once when its block is full, when the queue is
// nearly full or when a walk waits for any queued line.
module hd_age_lines
  import hd_pkg::*;
#(
    parameter  int DEPTH   = 8,
    parameter  int WALKS   = 8,
    parameter  int HOLD    = 32,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Appends
    input  logic                                append_valid,
    input  logic            [TIMER_BLOCK_W-1:0] append_block,
    input  logic            [              2:0] append_word,
    input  logic                                append_link,
    input  hd_timer_link_t                      append_link_data,
    input  hd_timer_entry_t                     append_entry,
    output logic            [      COUNT_W-1:0] used,

    // Line writes, oldest first
    output logic                     line_valid,
    input  logic                     line_ready,
    output logic [TIMER_BLOCK_W-1:0] line_block,
    output logic [       LINE_W-1:0] line_data,
    output logic [   LINE_BYTES-1:0] line_strobe,

    // Walk hazards
    input  logic [WALKS-1:0][TIMER_BLOCK_W-1:0] walk_block,
    output logic [WALKS-1:0]                    walk_blocked
);

  localparam int INDEX_W = $clog2(DEPTH);
  localparam int WORDS = TIMER_BLOCK_ENTRIES + 1;
  localparam int WORD_BYTES = LINE_BYTES / WORDS;
  localparam logic [INDEX_W-1:0] LAST = INDEX_W'(DEPTH - 1);

  logic [  DEPTH-1:0]                                      valid;
  logic [  DEPTH-1:0][TIMER_BLOCK_W-1:0]                   block;
  logic [  DEPTH-1:0][        WORDS-1:0]                   mask;
  logic [  DEPTH-1:0][        WORDS-1:0][LINE_W/WORDS-1:0] word;
  logic [INDEX_W-1:0]                                      head;
  logic [INDEX_W-1:0]                                      tail;

  // ---------------------------------------------------------------------------
  // Merge or allocate
  // ---------------------------------------------------------------------------

  logic                                                    send;
  logic [  DEPTH-1:0]                                      match;
  logic                                                    merge;
  logic [INDEX_W-1:0]                                      merge_index;
  logic                                                    allocate;
  logic [  WORDS-1:0]                                      append_mask;
  logic [ LINE_W-1:0]                                      append_data;

  assign send = line_valid && line_ready;

  // The line leaving this cycle takes no more entries
  always_comb begin
    for (int index = 0; index < DEPTH; index++) begin
      match[index] = valid[index] && block[index] == append_block &&
          !(send && head == INDEX_W'(index));
    end
  end

  hd_prio_enc #(
      .N(DEPTH)
  ) u_match (
      .request(match),
      .index  (merge_index),
      .found  (merge)
  );

  assign allocate = append_valid && !merge;

  always_comb begin
    append_mask = WORDS'(1) << append_word;
    append_data = '0;
    append_data[64*append_word+:64] = append_entry;
    if (append_link) begin
      append_mask[0]    = 1'b1;
      append_data[63:0] = append_link_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid <= '0;
      head  <= '0;
      tail  <= '0;
    end else begin
      if (send) begin
        valid[head] <= 1'b0;
        head        <= head == LAST ? '0 : head + 1'b1;
      end
      if (allocate) begin
        valid[tail] <= 1'b1;
        tail        <= tail == LAST ? '0 : tail + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (append_valid && merge) begin
      for (int index = 0; index < WORDS; index++) begin
        if (append_mask[index]) begin
          word[merge_index][index] <= append_data[64*index+:64];
        end
      end
      mask[merge_index] <= mask[merge_index] | append_mask;
    end
    if (allocate) begin
      block[tail] <= append_block;
      mask[tail]  <= append_mask;
      word[tail]  <= append_data;
    end
  end

  always_comb begin
    used = '0;
    for (int index = 0; index < DEPTH; index++) begin
      used += COUNT_W'(valid[index]);
    end
  end

  // ---------------------------------------------------------------------------
  // Line out
  // ---------------------------------------------------------------------------

  localparam int HOLD_W = $clog2(HOLD + 1);

  logic [HOLD_W-1:0] held;
  logic              release_line;
  logic              walk_waits;

  // A walk waiting on a queued block releases the line a cycle later, which
  // keeps the block compare off the memory port's handshake
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      walk_waits <= 1'b0;
    end else begin
      walk_waits <= walk_blocked != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || send || !valid[head]) begin
      held <= '0;
    end else if (held != HOLD_W'(HOLD)) begin
      held <= held + 1'b1;
    end
  end

  assign release_line = mask[head][WORDS-1] || held == HOLD_W'(HOLD) ||
      32'(used) >= DEPTH - 2 || walk_waits;
  assign line_valid = valid[head] && release_line;
  assign line_block = block[head];
  assign line_data = word[head];

  always_comb begin
    for (int index = 0; index < WORDS; index++) begin
      line_strobe[WORD_BYTES*index+:WORD_BYTES] = {WORD_BYTES{mask[head][index]}};
    end
  end

  // ---------------------------------------------------------------------------
  // Walk hazards
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int walk = 0; walk < WALKS; walk++) begin
      walk_blocked[walk] = 1'b0;
      for (int index = 0; index < DEPTH; index++) begin
        if (valid[index] && block[index] == walk_block[walk]) begin
          walk_blocked[walk] = 1'b1;
        end
      end
    end
  end

endmodule
