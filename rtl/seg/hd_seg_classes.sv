// =============================================================================
// hd_seg_classes.sv: holders by chunk class and victim choice
// =============================================================================

// Each class is a bitmap over holders, in a word RAM addressed by class and
// word, with one summary bit per word in a row RAM addressed by class. A move
// is a clear and a set, one RAM operation a cycle. The victim is a holder of
// the highest non-empty class. Its search runs while no update is in flight
// and holds updates off for two cycles, so it needs no forwarding.
//
// A word counts only while its summary bit is set, so reset clears the
// summary rows alone and the word RAM is never swept. This keeps the start-up
// to one cycle per class instead of one per word.
module hd_seg_classes
  import hd_pkg::*;
  import hd_seg_pkg::*;
#(
    parameter int HOLDER_BITS = HOLDER_W
) (
    input  logic                           clk,
    input  logic                           rst_n,
    output logic                           ready,
    // Moves
    input  logic                           move_valid,
    output logic                           move_ready,
    input  seg_move_t                      move,
    output logic      [               4:0] move_count,
    // Victim
    input  logic                           find_request,
    output logic                           find_valid,
    output logic      [      HOLDER_W-1:0] find_holder,
    output logic                           any_holder,
    output logic      [HOLDER_CLASS_W-1:0] largest_class
);

  localparam int BIT_W = $clog2(WORD_BITS);
  localparam int WORD_W = (HOLDER_BITS > BIT_W) ? HOLDER_BITS - BIT_W : 1;
  localparam int WORDS_PER_CLASS = 1 << (HOLDER_BITS - BIT_W);
  localparam int ROWS = 1 << HOLDER_CLASS_W;
  localparam int WORD_ADDR_W = HOLDER_CLASS_W + WORD_W;
  localparam int COUNT_W = HOLDER_BITS + 1;
  localparam int MOVE_DEPTH = 16;

  // ---------------------------------------------------------------------------
  // Reset sweep
  // ---------------------------------------------------------------------------

  logic                      sweep_active;
  logic [HOLDER_CLASS_W-1:0] sweep_address;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_active  <= 1'b1;
      sweep_address <= '0;
    end else if (sweep_active) begin
      sweep_address <= sweep_address + 1'b1;
      if (sweep_address == '1) begin
        sweep_active <= 1'b0;
      end
    end
  end

  assign ready = !sweep_active;

  // ---------------------------------------------------------------------------
  // Move queue, split into clear and set
  // ---------------------------------------------------------------------------

  logic                                 head_valid;
  logic                                 head_pop;
  seg_move_t                            head;
  logic                                 head_cleared;
  logic                                 issue_allowed;
  logic                                 issue;
  logic                                 issue_set;
  logic      [      HOLDER_CLASS_W-1:0] issue_class;
  logic      [$clog2(MOVE_DEPTH+1)-1:0] queue_count;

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

  // The clear half goes first; a move with neither half is popped at once
  always_comb begin
    issue       = 1'b0;
    issue_set   = 1'b0;
    head_pop    = 1'b0;
    issue_class = head.new_class;
    if (head_valid && issue_allowed) begin
      if (head.old_valid && !head_cleared) begin
        issue       = 1'b1;
        issue_class = head.old_class;
        head_pop    = !head.new_valid;
      end else begin
        issue     = head.new_valid;
        issue_set = 1'b1;
        head_pop  = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_cleared <= 1'b0;
    end else if (head_pop) begin
      head_cleared <= 1'b0;
    end else if (issue) begin
      head_cleared <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Update pipeline
  // ---------------------------------------------------------------------------

  logic                      u1_valid;
  logic                      u1_set;
  logic [HOLDER_CLASS_W-1:0] u1_class;
  logic [        WORD_W-1:0] u1_word;
  logic [         BIT_W-1:0] u1_bit;
  logic [        WORD_W-1:0] issue_word;

  assign issue_word = WORD_W'(head.holder >> BIT_W);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      u1_valid <= 1'b0;
    end else begin
      u1_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      u1_set   <= issue_set;
      u1_class <= issue_class;
      u1_word  <= issue_word;
      u1_bit   <= head.holder[BIT_W-1:0];
    end
  end

  // Word RAM
  logic                      word_read;
  logic [   WORD_ADDR_W-1:0] word_read_address;
  logic [     WORD_BITS-1:0] word_read_data;
  logic                      word_write;
  logic [   WORD_ADDR_W-1:0] word_write_address;
  logic [     WORD_BITS-1:0] word_write_data;
  logic                      word_last_valid;
  logic [   WORD_ADDR_W-1:0] word_last_address;
  logic [     WORD_BITS-1:0] word_last_data;
  logic [     WORD_BITS-1:0] word_stored;
  logic [     WORD_BITS-1:0] word_old;
  logic [     WORD_BITS-1:0] word_new;
  logic [   WORD_ADDR_W-1:0] u1_address;
  logic                      bit_was;
  logic                      summary_change;

  // Victim search
  logic                      find_s0;
  logic                      find_s1;
  logic [HOLDER_CLASS_W-1:0] find_class;
  logic [        WORD_W-1:0] find_word;
  logic [        WORD_W-1:0] row_pick;
  logic                      row_found;

  // Summary RAM ports
  logic                       row_read;
  logic [ HOLDER_CLASS_W-1:0] row_read_address;
  logic [WORDS_PER_CLASS-1:0] row_read_data;
  logic                       row_write;
  logic [ HOLDER_CLASS_W-1:0] row_write_address;
  logic [WORDS_PER_CLASS-1:0] row_write_data;
  logic                       row_last_valid;
  logic [ HOLDER_CLASS_W-1:0] row_last_address;
  logic [WORDS_PER_CLASS-1:0] row_last_data;
  logic [WORDS_PER_CLASS-1:0] row_old;
  logic [WORDS_PER_CLASS-1:0] row_new;

  assign u1_address = {u1_class, u1_word};
  assign word_stored = (word_last_valid && word_last_address == u1_address) ? word_last_data :
      word_read_data;
  assign word_old = row_old[u1_word] ? word_stored : '0;
  assign bit_was = word_old[u1_bit];
  assign word_new = u1_set ? (word_old | (WORD_BITS'(1) << u1_bit)) :
      (word_old & ~(WORD_BITS'(1) << u1_bit));
  assign summary_change = u1_valid && ((word_old == '0) != (word_new == '0));

  assign word_read = issue || find_s1;
  assign word_read_address = find_s1 ? {find_class, row_pick} : {issue_class, issue_word};
  assign word_write = u1_valid;
  assign word_write_address = u1_address;
  assign word_write_data = word_new;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_last_valid <= 1'b0;
    end else begin
      word_last_valid <= u1_valid;
    end
  end

  always_ff @(posedge clk) begin
    word_last_address <= u1_address;
    word_last_data    <= word_new;
  end

  hd_ram_1r1w #(
      .WIDTH(WORD_BITS),
      .DEPTH(ROWS * WORDS_PER_CLASS)
  ) u_words (
      .clk          (clk),
      .write_enable (word_write),
      .write_address(word_write_address),
      .write_data   (word_write_data),
      .read_enable  (word_read),
      .read_address (word_read_address),
      .read_data    (word_read_data)
  );

  // Summary RAM, read with the word and written in the same cycle
  assign row_old = (row_last_valid && row_last_address == u1_class) ? row_last_data : row_read_data;
  always_comb begin
    row_new          = row_old;
    row_new[u1_word] = word_new != '0;
  end

  assign row_read = issue || find_s0;
  assign row_read_address = find_s0 ? largest_class : issue_class;
  assign row_write = sweep_active || summary_change;
  assign row_write_address = sweep_active ? sweep_address : u1_class;
  assign row_write_data = sweep_active ? '0 : row_new;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_last_valid <= 1'b0;
    end else begin
      row_last_valid <= summary_change;
    end
  end

  always_ff @(posedge clk) begin
    row_last_address <= u1_class;
    row_last_data    <= row_new;
  end

  hd_ram_1r1w #(
      .WIDTH(WORDS_PER_CLASS),
      .DEPTH(ROWS)
  ) u_rows (
      .clk          (clk),
      .write_enable (row_write),
      .write_address(row_write_address),
      .write_data   (row_write_data),
      .read_enable  (row_read),
      .read_address (row_read_address),
      .read_data    (row_read_data)
  );

  // ---------------------------------------------------------------------------
  // Class counts
  // ---------------------------------------------------------------------------

  logic [HOLDER_CLASSES-1:0]              nonempty;
  logic [HOLDER_CLASSES-1:0][COUNT_W-1:0] class_count;
  logic [HOLDER_CLASSES-1:0]              reversed;
  logic [HOLDER_CLASS_W-1:0]              reversed_index;

  // The count change is registered first, because the bit it depends on
  // comes through the word RAM, its forwarding and a 64-way select. A search
  // waits for it like for the rest of the update pipeline.
  logic                      count_valid;
  logic                      count_set;
  logic [HOLDER_CLASS_W-1:0] count_class;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_valid <= 1'b0;
    end else begin
      count_valid <= u1_valid && (bit_was != u1_set);
    end
  end

  always_ff @(posedge clk) begin
    count_set   <= u1_set;
    count_class <= u1_class;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_count <= '0;
    end else if (count_valid) begin
      for (int index = 0; index < HOLDER_CLASSES; index++) begin
        if (count_class == HOLDER_CLASS_W'(index)) begin
          class_count[index] <= count_set ? class_count[index] + 1'b1 : class_count[index] - 1'b1;
        end
      end
    end
  end

  for (genvar index = 0; index < HOLDER_CLASSES; index++) begin : g_class
    assign nonempty[index] = class_count[index] != '0;
    assign reversed[index] = nonempty[HOLDER_CLASSES-1-index];
  end

  hd_prio_enc #(
      .N(HOLDER_CLASSES)
  ) u_largest (
      .request(reversed),
      .index  (reversed_index),
      .found  (any_holder)
  );

  assign largest_class = HOLDER_CLASS_W'(HOLDER_CLASSES - 1) - reversed_index;

  // ---------------------------------------------------------------------------
  // Victim search
  // ---------------------------------------------------------------------------

  logic             pipeline_idle;
  logic [BIT_W-1:0] bit_pick;
  logic             bit_found;
  logic             find_s2;

  assign pipeline_idle = !u1_valid && !row_last_valid && !word_last_valid && !count_valid;
  assign issue_allowed = ready && !find_s0 && !find_s1 && !(find_request && any_holder &&
      pipeline_idle && !find_s2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      find_s0 <= 1'b0;
      find_s1 <= 1'b0;
      find_s2 <= 1'b0;
    end else begin
      find_s0 <= ready && find_request && any_holder && pipeline_idle && !find_s0 &&
          !find_s1 && !find_s2;
      find_s1 <= find_s0;
      find_s2 <= find_s1 && row_found;
    end
  end

  always_ff @(posedge clk) begin
    if (find_s0) begin
      find_class <= largest_class;
    end
    if (find_s1) begin
      find_word <= row_pick;
    end
  end

  hd_prio_enc #(
      .N(WORDS_PER_CLASS)
  ) u_row_pick (
      .request(row_read_data),
      .index  (row_pick),
      .found  (row_found)
  );

  hd_prio_enc #(
      .N(WORD_BITS)
  ) u_bit_pick (
      .request(word_read_data),
      .index  (bit_pick),
      .found  (bit_found)
  );

  assign find_valid  = find_s2 && bit_found;
  assign find_holder = HOLDER_W'({find_word, bit_pick});

endmodule
