// =============================================================================
// hd_age_lines.sv: block write queue of whole tail blocks
// =============================================================================

// Every line is a whole block, a tail block written when its seventh entry
// arrived, so lines leave in order as soon as they are queued. A walk reads a
// block only while no line of it is queued. The block number is added to the
// low bits of the line base as the block is queued, and the high bits are
// picked by the carry as it leaves, so the memory request never waits on a
// sum.
module hd_age_lines
  import hd_pkg::*;
#(
    parameter  int DEPTH   = 8,
    parameter  int WALKS   = 8,
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int HIGH_W  = HBM_LINE_ADDR_W - TIMER_BLOCK_W
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       clear,
    input logic [HBM_LINE_ADDR_W-1:0] line_base,
    input logic [         HIGH_W-1:0] line_high_next,

    // Full blocks
    input  logic                     append_valid,
    input  logic [TIMER_BLOCK_W-1:0] append_block,
    input  logic [       LINE_W-1:0] append_data,
    output logic [      COUNT_W-1:0] used,

    // Line writes, oldest first
    output logic                       line_valid,
    input  logic                       line_ready,
    output logic [HBM_LINE_ADDR_W-1:0] line_address,
    output logic [         LINE_W-1:0] line_data,

    // Walk hazards
    input  logic [WALKS-1:0][TIMER_BLOCK_W-1:0] walk_block,
    output logic [WALKS-1:0]                    walk_blocked
);

  localparam int INDEX_W = $clog2(DEPTH);
  localparam logic [INDEX_W-1:0] LAST = INDEX_W'(DEPTH - 1);

  logic [  DEPTH-1:0]                    valid;
  logic [  DEPTH-1:0][TIMER_BLOCK_W-1:0] block;
  logic [  DEPTH-1:0][       LINE_W-1:0] data;
  logic [  DEPTH-1:0][  TIMER_BLOCK_W:0] address_low;
  logic [INDEX_W-1:0]                    head;
  logic [INDEX_W-1:0]                    tail;
  logic                                  send;

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------

  assign send = line_valid && line_ready;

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
      if (append_valid) begin
        valid[tail] <= 1'b1;
        tail        <= tail == LAST ? '0 : tail + 1'b1;
      end
    end
  end

  // A free slot at the tail takes the data in every cycle, which keeps the
  // append's valid, decided late in stage B, off the enables of the line
  always_ff @(posedge clk) begin
    if (!valid[tail]) begin
      block[tail]   <= append_block;
      address_low[tail] <= {1'b0, line_base[TIMER_BLOCK_W-1:0]} + {1'b0, append_block};
      data[tail]    <= append_data;
    end
  end

  always_comb begin
    used = '0;
    for (int index = 0; index < DEPTH; index++) begin
      used += COUNT_W'(valid[index]);
    end
  end

  assign line_valid = valid[head];
  assign line_address = {
    address_low[head][TIMER_BLOCK_W] ? line_high_next : line_base[HBM_LINE_ADDR_W-1:TIMER_BLOCK_W],
    address_low[head][TIMER_BLOCK_W-1:0]
  };
  assign line_data = data[head];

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
