// =============================================================================
// hd_age_wheel.sv: wheel position, tick lists and block pool
// =============================================================================

// Every change of a tick's list goes through one pipeline on the head RAM:
// the take stage registers the op and its tick, stage A reads the head, stage
// R registers the read and stage B updates the head into the forward
// register. Two more registers delay the head, and the first of them writes
// the RAM. The read misses the writes of the four ops ahead of it. The
// writes of the three ops furthest ahead are forwarded into stage R, and that
// of the op just ahead into stage B, where a compare made in stage R selects
// it.
//
// Appends gather in the tick's tail block, six entries in RAMs of one entry
// each beside the heads, read in stage A with the head and forwarded the same
// way. The seventh entry completes the block, which is written to memory as
// one line at the head of one of the tick's two chains. The chains take
// blocks in turn, so a fired tick is walked as two chains at once and its
// list takes half the memory latencies. A fired tick's tail entries go to
// the walks with its detach and are never read from memory.
//
// An entry carries the stamp that the flow table wrote to the flow's timer
// field with the key line, and a visit's arm keeps it, so the wheel writes
// no field. The head keeps the entry count of each chain, so a walk that
// gives up on an unreadable block knows how many entries it lost.
module hd_age_wheel
  import hd_pkg::*;
#(
    parameter  int RECYCLE_DEPTH = 512,
    parameter  int WALKS         = 8,
    localparam int WALK_W        = $clog2(WALKS),
    localparam int COUNT_W       = TIMER_BLOCK_W + 3,
    localparam int LINE_HIGH_W   = HBM_LINE_ADDR_W - TIMER_BLOCK_W
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic [         TIME_W-1:0] time_ns,
    input  logic [               31:0] tick_ns,
    input  logic [HBM_LINE_ADDR_W-1:0] line_base,
    input  logic [    LINE_HIGH_W-1:0] line_high_next,
    input  logic                       clear,
    output logic                       clear_busy,

    // Position
    output logic [TICK_W-1:0] position,
    output logic [TIME_W-1:0] fire_time,
    output logic              fire,

    // Arm requests; drop consumes a request without writing it
    input  logic                         arm_valid,
    output logic                         arm_ready,
    input  logic                         arm_drop,
    input  logic            [TICK_W-1:0] arm_base,
    input  logic            [TICK_W-1:0] arm_distance,
    input  hd_timer_entry_t              arm_entry,
    output logic                         stat_lost,

    // Entries of fired ticks
    output logic                      entry_valid,
    input  logic                      entry_ready,
    output hd_timer_entry_t           entry,
    output logic            [    4:0] entry_count,
    output logic            [WALKS:0] walking,

    // Block lines
    output logic                       line_valid,
    input  logic                       line_ready,
    output logic [HBM_LINE_ADDR_W-1:0] line_address,
    output logic [         LINE_W-1:0] line_data,

    // Chain pushes of freed blocks
    output logic                               push_valid,
    input  logic                               push_ready,
    output logic           [TIMER_BLOCK_W-1:0] push_block,
    output hd_timer_link_t                     push_link,

    // Block reads: list walk and chain pop
    output logic                               walk_read_valid,
    input  logic                               walk_read_ready,
    output logic           [TIMER_BLOCK_W-1:0] walk_read_block,
    output logic           [       WALK_W-1:0] walk_read_walk,
    input  logic                               walk_rsp_valid,
    input  logic           [       WALK_W-1:0] walk_rsp_walk,
    input  logic                               walk_rsp_error,
    input  logic           [       LINE_W-1:0] walk_rsp_data,
    output logic                               chain_read_valid,
    input  logic                               chain_read_ready,
    output logic           [TIMER_BLOCK_W-1:0] chain_read_block,
    input  logic                               chain_rsp_valid,
    input  logic                               chain_rsp_error,
    input  hd_timer_link_t                     chain_rsp_link,

    // Blocks that stayed unreadable, with the entries lost behind them
    output logic               unreadable,
    output logic [COUNT_W-1:0] unreadable_lost
);

  localparam int CHAIN_W = 1 + TIMER_BLOCK_W + COUNT_W;
  localparam int TAIL_WORDS = TIMER_BLOCK_ENTRIES - 1;
  localparam int ENTRY_W = $bits(hd_timer_entry_t);
  localparam int TRIES = 4;
  localparam int TRY_W = $clog2(TRIES);
  localparam int HEAD_W = 3 + 2 * CHAIN_W;
  localparam int SPARE_DEPTH = 8;
  localparam int SPARE_COUNT_W = $clog2(SPARE_DEPTH + 1);
  localparam int SPARES_HELD = 4;
  localparam int LINE_DEPTH = 8;
  localparam int LINE_COUNT_W = $clog2(LINE_DEPTH + 1);
  localparam logic [2:0] TAIL_FULL = 3'(TAIL_WORDS);
  localparam logic [COUNT_W-1:0] BLOCK_ENTRIES = COUNT_W'(TIMER_BLOCK_ENTRIES);

  typedef struct packed {
    logic                     valid;
    logic [TIMER_BLOCK_W-1:0] block;
    logic [COUNT_W-1:0]       count;
  } chain_t;

  // current holds the block written last, and other takes the next one
  typedef struct packed {
    logic [2:0] tail;
    chain_t     current;
    chain_t     other;
  } head_t;

  // ---------------------------------------------------------------------------
  // Clear
  // ---------------------------------------------------------------------------

  // A reset clears the heads as a table clear does, so the wheel never walks
  // a list left from before
  logic              clearing;
  logic [TICK_W-1:0] clear_index;
  logic              walk_discard;
  logic              chain_busy;
  logic              chain_discard;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing    <= 1'b1;
      clear_index <= '0;
    end else if (clear) begin
      clearing    <= 1'b1;
      clear_index <= '0;
    end else if (clearing) begin
      clear_index <= clear_index + 1'b1;
      if (clear_index == TICK_W'(WHEEL_TICKS - 1)) begin
        clearing <= 1'b0;
      end
    end
  end

  // Reads issued before a clear are waited for and dropped
  assign clear_busy = clearing || walk_discard || chain_discard;

  // ---------------------------------------------------------------------------
  // Position
  // ---------------------------------------------------------------------------

  localparam int START_W = 3;
  localparam logic [START_W-1:0] START_LOADED = START_W'(3);
  localparam logic [START_W-1:0] START_SETTLED = START_W'(5);

  logic               running;
  logic [START_W-1:0] starting;
  logic               due;
  logic [ TIME_W-1:0] next_fire;
  logic [ TIME_W-1:0] following;
  logic [       32:0] following_low;
  logic [       31:0] following_high;
  logic               walk_room;
  logic               take_detach;
  logic               op_a_valid;
  logic               op_a_detach;
  logic               op_r_valid;
  logic               op_r_detach;
  logic               op_b_valid;
  logic               op_b_detach;

  // The time is registered ahead of the compare, which keeps the time port
  // off it. A tick fires one cycle later for it, at the same fire time.
  logic [ TIME_W-1:0] time_held;

  always_ff @(posedge clk) begin
    time_held <= time_ns;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due <= 1'b0;
    end else begin
      due <= time_held >= next_fire;
    end
  end

  // The time base restarts when a clear ends, so the clear's own length
  // never shows as late ticks
  assign fire = running && due && walk_room && !(op_a_valid && op_a_detach) &&
      !(op_r_valid && op_r_detach) && !(op_b_valid && op_b_detach) && !clear_busy && !clear;
  assign take_detach = fire;

  // The period is registered, which keeps the configuration port off the
  // sums. A TICK_NS change takes effect one cycle later.
  logic [31:0] period;

  always_ff @(posedge clk) begin
    period <= tick_ns;
  end

  // The fire time that follows the next one is summed in two halves, one
  // cycle each, so it settles two cycles after the next fire time changes.
  // Ticks fire at least three cycles apart, because a fire waits for the
  // detach ahead of it, so the sum has settled at every fire.
  always_ff @(posedge clk) begin
    following_low  <= {1'b0, next_fire[31:0]} + {1'b0, period};
    following_high <= next_fire[TIME_W-1:32];
    following      <= {following_high + 32'(following_low[32]), following_low[31:0]};
  end

  // A start samples the time as both the current and the next fire time,
  // takes the next one from the sum once that has settled, and runs when
  // the sum has settled again, which keeps the time port off the adder. The
  // first tick therefore fires one period after the start.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      running   <= 1'b0;
      starting  <= '0;
      position  <= '0;
      fire_time <= '0;
      next_fire <= '0;
    end else if (period == '0 || clear_busy) begin
      running  <= 1'b0;
      starting <= '0;
    end else if (!running && starting == '0) begin
      starting  <= START_W'(1);
      fire_time <= time_ns;
      next_fire <= time_ns;
    end else if (!running) begin
      starting <= starting + 1'b1;
      if (starting == START_LOADED) begin
        next_fire <= following;
      end
      if (starting == START_SETTLED) begin
        running  <= 1'b1;
        starting <= '0;
      end
    end else if (fire) begin
      position  <= position + 1'b1;
      fire_time <= next_fire;
      next_fire <= following;
    end
  end

  // ---------------------------------------------------------------------------
  // Block pool
  // ---------------------------------------------------------------------------

  logic                               spare_push;
  logic           [TIMER_BLOCK_W-1:0] spare_in;
  logic                               spare_valid;
  logic                               spare_pop;
  logic           [TIMER_BLOCK_W-1:0] spare;
  logic           [SPARE_COUNT_W-1:0] spare_count;
  logic                               spare_room;
  logic                               recycle_push;
  logic                               recycle_ready;
  logic           [TIMER_BLOCK_W-1:0] recycle_in;
  logic                               recycle_valid;
  logic                               recycle_pop;
  logic           [TIMER_BLOCK_W-1:0] recycle_out;
  logic                               chain_valid;
  logic           [TIMER_BLOCK_W-1:0] chain_head;
  logic                               chain_take;
  logic           [TIMER_BLOCK_W-1:0] bump;
  logic                               bump_left;
  logic                               from_bump;
  logic                               pool_dry;
  logic                               free_valid;
  logic           [TIMER_BLOCK_W-1:0] free_block;
  logic                               free_done;
  logic                               freed_valid;
  logic           [TIMER_BLOCK_W-1:0] freed_block;
  // The spare bits of a link are not read
  /* verilator lint_off UNUSEDSIGNAL */
  hd_timer_link_t                     chain_link;
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH(TIMER_BLOCK_W),
      .DEPTH(SPARE_DEPTH)
  ) u_spare (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .in_valid (spare_push),
      .in_ready (),
      .in_data  (spare_in),
      .out_valid(spare_valid),
      .out_ready(spare_pop),
      .out_data (spare),
      .count    (spare_count)
  );

  // Paired entries keep the write mask off the pointer
  hd_fifo_ram #(
      .WIDTH (TIMER_BLOCK_W),
      .DEPTH (RECYCLE_DEPTH),
      .PAIRED(1'b1)
  ) u_recycle (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (recycle_push),
      .in_ready (recycle_ready),
      .in_data  (recycle_in),
      .out_valid(recycle_valid),
      .out_ready(recycle_pop),
      .out_data (recycle_out),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Refill the spares from recycled blocks, then the chain, then unused blocks.
  // Blocks recycled before a clear are drained and dropped during it.
  assign bump_left  = bump < TIMER_BLOCK_W'(TIMER_BLOCKS);
  assign spare_room = (32'(spare_count) + 32'(chain_busy)) < SPARE_DEPTH;
  // A chain read that fails is retried up to three times, and the chain is
  // then given up with its blocks
  logic             chain_good;
  logic             chain_retry;
  logic             chain_drop;
  logic             chain_wanted;
  logic [TRY_W-1:0] chain_tries;

  assign chain_good = chain_rsp_valid && !chain_rsp_error && !chain_discard;
  assign chain_retry = chain_rsp_valid && chain_rsp_error && !chain_discard &&
      (chain_tries != TRY_W'(TRIES - 1)) && !clearing;
  assign chain_drop = chain_rsp_valid && chain_rsp_error && !chain_discard && !chain_retry;

  assign recycle_pop = recycle_valid && (clearing || (spare_room && !chain_rsp_valid && !chain_discard));
  assign chain_wanted = spare_room && !recycle_valid && chain_valid && !chain_busy && !clearing;
  assign chain_take = chain_wanted && !clear;
  assign chain_read_block = chain_head;
  assign chain_link = chain_rsp_link;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chain_read_valid <= 1'b0;
    end else if (chain_take || chain_retry) begin
      chain_read_valid <= 1'b1;
    end else if (chain_read_ready) begin
      chain_read_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (chain_take) begin
      chain_tries <= '0;
    end else if (chain_retry) begin
      chain_tries <= chain_tries + 1'b1;
    end
  end

  always_comb begin
    spare_push = 1'b0;
    from_bump  = 1'b0;
    spare_in   = recycle_out;
    if (clearing || chain_discard) begin
      spare_push = 1'b0;
    end else if (chain_rsp_valid) begin
      spare_push = chain_good;
      spare_in   = chain_head;
    end else if (recycle_valid && spare_room) begin
      spare_push = 1'b1;
    end else if (spare_room && !chain_valid && !chain_busy && bump_left) begin
      spare_push = 1'b1;
      from_bump  = 1'b1;
      spare_in   = bump;
    end
  end

  // A freed block waits in a register and goes on to the recycle FIFO, or to
  // the head of the chain when that is full. The register keeps the memory
  // port's handshake off the walk's line queue. The chain is left alone while
  // a pop is reading its head. A push waits out a pop that only a clear holds
  // back, which keeps the clear input off the memory port's arbiter and the
  // walks' read count behind it. The block is dropped by the clear anyway.
  assign free_done = free_valid && (!freed_valid || recycle_ready);
  assign recycle_push = freed_valid && recycle_ready && !clearing;
  assign push_block = freed_block;
  assign push_link = '{next_valid: chain_valid, spare: '0, next: chain_head};
  assign push_valid = freed_valid && !recycle_ready && !chain_busy && !chain_wanted && !clearing;
  assign recycle_in = freed_block;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || clearing) begin
      freed_valid <= 1'b0;
    end else if (free_done) begin
      freed_valid <= 1'b1;
    end else if (recycle_push || (push_valid && push_ready)) begin
      freed_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (free_done) begin
      freed_block <= free_block;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chain_valid   <= 1'b0;
      chain_busy    <= 1'b0;
      chain_discard <= 1'b0;
      bump          <= '0;
    end else begin
      if (chain_take) begin
        chain_busy <= 1'b1;
      end else if (chain_rsp_valid && !chain_retry) begin
        chain_busy <= 1'b0;
      end

      // A pop in flight at a clear is waited for and dropped. A response in
      // the clear's own cycle ends the pop unless it is retried.
      if (clear) begin
        chain_discard <= chain_busy && !(chain_rsp_valid && !chain_retry);
      end else if (chain_rsp_valid) begin
        chain_discard <= 1'b0;
      end

      if (clear) begin
        chain_valid <= 1'b0;
      end else if (chain_good) begin
        chain_valid <= chain_link.next_valid;
      end else if (chain_drop) begin
        chain_valid <= 1'b0;
      end else if (push_valid && push_ready) begin
        chain_valid <= 1'b1;
      end

      if (clear) begin
        bump <= '0;
      end else if (from_bump) begin
        bump <= bump + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (chain_good) begin
      chain_head <= chain_link.next;
    end else if (push_valid && push_ready) begin
      chain_head <= freed_block;
    end
  end

  // With no source left the spares are not waited for, and an append that
  // finds none is lost, so the walk that frees blocks never waits on an arm
  assign pool_dry = !recycle_valid && !chain_valid && !chain_busy && !bump_left && !freed_valid;

  // ---------------------------------------------------------------------------
  // Take stage
  // ---------------------------------------------------------------------------

  // Room is counted for the ops in the stages up to stage B, and four spares
  // are held back because each of those ops and the one taken can start a
  // block.
  logic                    write_room;
  logic [             1:0] in_flight;
  logic                    take_append;
  logic [      TICK_W-1:0] take_tick;
  logic [      TICK_W-1:0] behind;
  logic [LINE_COUNT_W-1:0] line_count;

  assign in_flight = 2'(op_a_valid) + 2'(op_r_valid) + 2'(op_b_valid);
  assign write_room = 32'(line_count) + 32'(in_flight) < LINE_DEPTH;
  assign arm_ready = rst_n && !clearing && !fire && write_room && (spare_count >= SPARE_COUNT_W'(SPARES_HELD) || pool_dry);
  assign take_append = arm_valid && arm_ready && !arm_drop;

  // An arm that the wheel has passed meanwhile goes to the next tick
  assign behind = position - arm_base;
  assign take_tick = take_detach ? position + 1'b1 :
      (arm_distance > behind) ? arm_base + arm_distance : position + 1'b1;

  logic                         op_a_append;
  logic            [TICK_W-1:0] op_a_tick;
  hd_timer_entry_t              op_a_entry;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      op_a_valid <= 1'b0;
    end else begin
      op_a_valid <= take_detach || take_append;
    end
  end

  always_ff @(posedge clk) begin
    if (take_detach || take_append) begin
      op_a_detach <= take_detach;
      op_a_append <= take_append;
      op_a_tick   <= take_tick;
      op_a_entry  <= arm_entry;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage A: head and tail read
  // ---------------------------------------------------------------------------

  logic                             head_read;
  logic            [    TICK_W-1:0] head_read_tick;
  logic            [    HEAD_W-1:0] head_read_data;
  hd_timer_entry_t [TAIL_WORDS-1:0] tail_read_data;
  logic                             head_update;
  logic            [    TICK_W-1:0] head_update_tick;
  head_t                            head_update_data;
  logic                             store;
  logic            [           2:0] store_word;
  logic                             forward_valid;
  logic            [    TICK_W-1:0] forward_tick;
  head_t                            forward_head;
  logic                             forward_store;
  logic            [           2:0] forward_word;
  hd_timer_entry_t                  forward_entry;
  logic                             forward_late_valid;
  logic            [    TICK_W-1:0] forward_late_tick;
  head_t                            forward_late_head;
  logic                             forward_late_store;
  logic            [           2:0] forward_late_word;
  hd_timer_entry_t                  forward_late_entry;
  logic                             forward_old_valid;
  logic            [    TICK_W-1:0] forward_old_tick;
  head_t                            forward_old_head;
  logic                             forward_old_store;
  logic            [           2:0] forward_old_word;
  hd_timer_entry_t                  forward_old_entry;

  assign head_read      = op_a_valid;
  assign head_read_tick = op_a_tick;

  hd_ram_1r1w #(
      .WIDTH(HEAD_W),
      .DEPTH(WHEEL_TICKS)
  ) u_heads (
      .clk          (clk),
      .write_enable (forward_late_valid),
      .write_address(forward_late_tick),
      .write_data   (forward_late_head),
      .read_enable  (head_read),
      .read_address (head_read_tick),
      .read_data    (head_read_data)
  );

  // One entry word is written per append. Each word has a RAM of its own,
  // whose write enable reaches one macro per row, because a lane mask over one
  // wide RAM put every mask bit on the 2,048 mask pins of its column.
  logic [TAIL_WORDS-1:0] tail_write;

  assign tail_write = forward_late_store ? TAIL_WORDS'(1) << forward_late_word : '0;

  for (genvar word = 0; word < TAIL_WORDS; word++) begin : g_tail
    hd_ram_1r1w #(
        .WIDTH(ENTRY_W),
        .DEPTH(WHEEL_TICKS)
    ) u_tail (
        .clk          (clk),
        .write_enable (tail_write[word]),
        .write_address(forward_late_tick),
        .write_data   (forward_late_entry),
        .read_enable  (head_read),
        .read_address (head_read_tick),
        .read_data    (tail_read_data[word])
    );
  end

  // ---------------------------------------------------------------------------
  // Stage R: head register
  // ---------------------------------------------------------------------------

  logic                             op_r_append;
  logic            [    TICK_W-1:0] op_r_tick;
  hd_timer_entry_t                  op_r_entry;
  head_t                            head_held;
  hd_timer_entry_t [TAIL_WORDS-1:0] tail_held;
  logic                             forward_near;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      op_r_valid <= 1'b0;
    end else begin
      op_r_valid <= head_read;
    end
  end

  always_ff @(posedge clk) begin
    if (head_read) begin
      op_r_detach <= op_a_detach;
      op_r_append <= op_a_append;
      op_r_tick   <= op_a_tick;
      op_r_entry  <= op_a_entry;
    end
  end

  // The register after the RAM keeps its row select off the head update
  always_ff @(posedge clk) begin
    if (op_r_valid) begin
      if (forward_valid && forward_tick == op_r_tick) begin
        head_held <= forward_head;
      end else if (forward_late_valid && forward_late_tick == op_r_tick) begin
        head_held <= forward_late_head;
      end else if (forward_old_valid && forward_old_tick == op_r_tick) begin
        head_held <= forward_old_head;
      end else begin
        head_held <= head_t'(head_read_data);
      end
    end
  end

  // Tail words are forwarded word by word, newest first. A word past the
  // tail's fill is never used, so a stale word left by a detach or a full
  // block does no harm.
  always_ff @(posedge clk) begin
    if (op_r_valid) begin
      for (int word = 0; word < TAIL_WORDS; word++) begin
        if (forward_store && forward_tick == op_r_tick && forward_word == 3'(word)) begin
          tail_held[word] <= forward_entry;
        end else if (forward_late_store && forward_late_tick == op_r_tick &&
                     forward_late_word == 3'(word)) begin
          tail_held[word] <= forward_late_entry;
        end else if (forward_old_store && forward_old_tick == op_r_tick &&
                     forward_old_word == 3'(word)) begin
          tail_held[word] <= forward_old_entry;
        end else begin
          tail_held[word] <= tail_read_data[word];
        end
      end
    end
  end

  logic                         op_b_append;
  logic            [TICK_W-1:0] op_b_tick;
  hd_timer_entry_t              op_b_entry;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      op_b_valid <= 1'b0;
    end else begin
      op_b_valid <= op_r_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (op_r_valid) begin
      op_b_detach <= op_r_detach;
      op_b_append <= op_r_append;
      op_b_tick   <= op_r_tick;
      op_b_entry  <= op_r_entry;
    end
  end

  // Stage B's write lands in the forward register as the op behind reaches
  // stage B, so the compare of the ticks is made one stage early
  always_ff @(posedge clk) begin
    forward_near <= head_update_tick == op_r_tick;
  end

  // ---------------------------------------------------------------------------
  // Stage B: head update
  // ---------------------------------------------------------------------------

  head_t                            head;
  head_t                            head_next;
  hd_timer_entry_t [TAIL_WORDS-1:0] tail_words;
  logic                             complete;
  logic                             lost;
  logic            [    LINE_W-1:0] block_line;

  assign head = (forward_valid && forward_near) ? forward_head : head_held;

  always_comb begin
    for (int word = 0; word < TAIL_WORDS; word++) begin
      tail_words[word] = (forward_store && forward_near && forward_word == 3'(word)) ?
          forward_entry : tail_held[word];
    end
  end

  assign complete   = head.tail == TAIL_FULL;
  assign lost       = op_b_valid && op_b_append && complete && !spare_valid;
  assign spare_pop  = op_b_valid && op_b_append && complete && spare_valid;
  assign store      = op_b_valid && op_b_append && !complete;
  assign store_word = head.tail;

  // A full block links to the head of the chain whose turn it is and becomes
  // the current one
  always_comb begin
    head_next = head;
    if (op_b_detach) begin
      head_next = '0;
    end else if (complete) begin
      head_next.tail = '0;
      head_next.current = '{
          valid: 1'b1,
          block: spare,
          count: (head.other.valid ? head.other.count : '0) + BLOCK_ENTRIES
      };
      head_next.other = head.current.valid ? head.current : head.other;
    end else begin
      head_next.tail = head.tail + 3'd1;
    end
  end

  // Word 0 links the chain, words 1 to 6 come from the tail and word 7 is
  // the append that completes the block
  always_comb begin
    block_line = '0;
    block_line[ENTRY_W-1:0] = hd_timer_link_t'{
        next_valid: head.other.valid,
        spare: '0,
        next: head.other.block
    };
    for (int word = 0; word < TAIL_WORDS; word++) begin
      block_line[ENTRY_W*(word+1)+:ENTRY_W] = tail_words[word];
    end
    block_line[ENTRY_W*TIMER_BLOCK_ENTRIES+:ENTRY_W] = op_b_entry;
  end

  assign head_update      = clearing || (op_b_valid && !lost);
  assign head_update_tick = clearing ? clear_index : op_b_tick;
  assign head_update_data = clearing ? '0 : head_next;

  // The RAMs are written from the second register of the chain, which keeps
  // the fan-out of their write data off stage B and the forward register that
  // stage B reads. The third register keeps the write one cycle longer,
  // because a read in the cycle of the write returned the old data.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_valid      <= 1'b0;
      forward_late_valid <= 1'b0;
      forward_old_valid  <= 1'b0;
      forward_store      <= 1'b0;
      forward_late_store <= 1'b0;
      forward_old_store  <= 1'b0;
    end else begin
      forward_valid      <= head_update;
      forward_late_valid <= forward_valid;
      forward_old_valid  <= forward_late_valid;
      forward_store      <= store && !clearing;
      forward_late_store <= forward_store;
      forward_old_store  <= forward_late_store;
    end
  end

  always_ff @(posedge clk) begin
    forward_tick       <= head_update_tick;
    forward_head       <= head_update_data;
    forward_word       <= store_word;
    forward_entry      <= op_b_entry;
    forward_late_tick  <= forward_tick;
    forward_late_head  <= forward_head;
    forward_late_word  <= forward_word;
    forward_late_entry <= forward_entry;
    forward_old_tick   <= forward_late_tick;
    forward_old_head   <= forward_late_head;
    forward_old_word   <= forward_late_word;
    forward_old_entry  <= forward_late_entry;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_lost <= 1'b0;
    end else begin
      stat_lost <= lost;
    end
  end

  // Full blocks
  logic                                write_push;
  logic [WALKS-1:0][TIMER_BLOCK_W-1:0] walk_block;
  logic [WALKS-1:0]                    walk_blocked;

  assign write_push = spare_pop;

  hd_age_lines #(
      .DEPTH(LINE_DEPTH),
      .WALKS(WALKS)
  ) u_lines (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .line_base     (line_base),
      .line_high_next(line_high_next),
      .append_valid  (write_push),
      .append_block  (spare),
      .append_data   (block_line),
      .used          (line_count),
      .line_valid    (line_valid),
      .line_ready    (line_ready),
      .line_address  (line_address),
      .line_data     (line_data),
      .walk_block    (walk_block),
      .walk_blocked  (walk_blocked)
  );

  // ---------------------------------------------------------------------------
  // List walks
  // ---------------------------------------------------------------------------

  logic               walk_start;
  logic               walk_lost;
  logic [COUNT_W-1:0] walk_lost_count;

  assign walk_start = op_b_valid && op_b_detach;

  hd_age_walk #(
      .WALKS(WALKS)
  ) u_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .clearing       (clearing),
      .start          (walk_start),
      .start_valid    ({head.other.valid, head.current.valid}),
      .start_block    ({head.other.block, head.current.block}),
      .start_count    ({head.other.count, head.current.count}),
      .start_tail_fill(head.tail),
      .start_tail     (tail_words),
      .room           (walk_room),
      .block_out      (walk_block),
      .blocked        (walk_blocked),
      .read_valid     (walk_read_valid),
      .read_ready     (walk_read_ready),
      .read_block     (walk_read_block),
      .read_walk      (walk_read_walk),
      .rsp_valid      (walk_rsp_valid),
      .rsp_walk       (walk_rsp_walk),
      .rsp_error      (walk_rsp_error),
      .rsp_data       (walk_rsp_data),
      .discarding     (walk_discard),
      .free_valid     (free_valid),
      .free_block     (free_block),
      .free_done      (free_done),
      .entry_valid    (entry_valid),
      .entry_ready    (entry_ready),
      .entry          (entry),
      .entry_count    (entry_count),
      .walking        (walking),
      .lost_valid     (walk_lost),
      .lost_count     (walk_lost_count)
  );

  // ---------------------------------------------------------------------------
  // Unreadable blocks
  // ---------------------------------------------------------------------------

  // A lost free chain loses no entries. A walk's loss and a chain's in one
  // cycle are reported in one event.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unreadable <= 1'b0;
    end else begin
      unreadable <= walk_lost || chain_drop;
    end
  end

  always_ff @(posedge clk) begin
    unreadable_lost <= walk_lost ? walk_lost_count : '0;
  end

endmodule
