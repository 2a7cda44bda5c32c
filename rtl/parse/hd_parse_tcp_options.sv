// =============================================================================
// hd_parse_tcp_options.sv: window scale and timestamp options of a TCP header
// =============================================================================

// The option list is walked as a chain of 4-byte blocks. For every byte the
// position of the following option is found first. Each block then maps the
// position at which the walk enters it to the position at which the walk
// leaves it, and those maps are chained, four blocks per stage. A later
// option of a kind replaces an earlier one. A malformed option (length below
// 2 or past the option area) ends the walk, and so does End of List.
module hd_parse_tcp_options
  import hd_parse_pkg::*;
(
    input  logic                         clk,
    input  logic [OPTION_BYTES-1:0][7:0] options,
    input  logic [             5:0]      length,
    output logic                         wscale_valid,
    output logic [             3:0]      wscale,
    output logic                         timestamp_valid,
    output logic [            31:0]      timestamp_value,
    output logic [            31:0]      timestamp_echo
);

  localparam int BLOCK = 4;
  localparam int BLOCKS = OPTION_BYTES / BLOCK;
  localparam int BLOCKS_PER_STAGE = 4;
  localparam int CHAIN_STAGES = (BLOCKS + BLOCKS_PER_STAGE - 1) / BLOCKS_PER_STAGE;
  localparam int POSITION_W = 6;
  localparam logic [POSITION_W-1:0] STOP = '1;

  localparam logic [7:0] KIND_END = 8'd0;
  localparam logic [7:0] KIND_NOP = 8'd1;
  localparam logic [7:0] KIND_WSCALE = 8'd3;
  localparam logic [7:0] KIND_TIMESTAMP = 8'd8;
  localparam logic [7:0] SIZE_WSCALE = 8'd3;
  localparam logic [7:0] SIZE_TIMESTAMP = 8'd10;
  localparam logic [7:0] WSCALE_MAX = 8'd14;

  // Carried from the first stage to the selection
  localparam int CARRY_STAGES = 2 + CHAIN_STAGES;

  typedef struct packed {
    logic [OPTION_BYTES-1:0][7:0] options;
    logic [OPTION_BYTES-1:0]      wscale_here;
    logic [OPTION_BYTES-1:0]      timestamp_here;
  } carry_t;

  logic   [OPTION_BYTES-1:0][POSITION_W-1:0] next_start;
  carry_t [CARRY_STAGES-1:0]                 carry;

  // ---------------------------------------------------------------------------
  // Next option start of every byte
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    for (int position = 0; position < OPTION_BYTES; position++) begin
      logic [7:0] kind;
      logic [7:0] size;
      logic       in_range;
      logic       fits;

      kind = options[position];
      size = (position + 1 < OPTION_BYTES) ? options[(position+1)%OPTION_BYTES] : 8'h0;
      in_range = 6'(position) < length;
      fits = (6'(position + 1) < length) && (size >= 8'd2) &&
          (9'(position) + 9'(size) <= 9'(length));

      if (!in_range || kind == KIND_END) begin
        next_start[position] <= STOP;
      end else if (kind == KIND_NOP) begin
        next_start[position] <= POSITION_W'(position + 1);
      end else if (!fits) begin
        next_start[position] <= STOP;
      end else begin
        next_start[position] <= POSITION_W'(position) + size[POSITION_W-1:0];
      end

      carry[0].wscale_here[position] <= in_range && fits && (kind == KIND_WSCALE) &&
          (size == SIZE_WSCALE);
      carry[0].timestamp_here[position] <= in_range && fits && (kind == KIND_TIMESTAMP) &&
          (size == SIZE_TIMESTAMP);
    end
    carry[0].options <= options;
  end

  for (genvar stage = 1; stage < CARRY_STAGES; stage++) begin : g_carry
    always_ff @(posedge clk) begin
      carry[stage] <= carry[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Block maps
  // ---------------------------------------------------------------------------

  // A walk that enters block b at entry e visits the marked bytes and leaves
  // at exit; an entry past the block passes through unchanged
  logic [BLOCKS-1:0][BLOCK-1:0][POSITION_W-1:0] block_exit;
  logic [BLOCKS-1:0][BLOCK-1:0][     BLOCK-1:0] block_visit;

  always_ff @(posedge clk) begin
    for (int block = 0; block < BLOCKS; block++) begin
      for (int entry = 0; entry < BLOCK; entry++) begin
        logic [POSITION_W-1:0] position;
        logic [     BLOCK-1:0] visited;

        position = POSITION_W'(BLOCK * block + entry);
        visited  = '0;
        for (int step = 0; step < BLOCK; step++) begin
          if (position < POSITION_W'(BLOCK * (block + 1))) begin
            visited[position[1:0]] = 1'b1;
            position = next_start[BLOCK*block+32'(position[1:0])];
          end
        end
        block_exit[block][entry]  <= position;
        block_visit[block][entry] <= visited;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Chain
  // ---------------------------------------------------------------------------

  // Stage s walks its blocks with their maps delayed by s cycles
  for (genvar stage = 0; stage < CHAIN_STAGES; stage++) begin : g_chain
    localparam int FIRST = stage * BLOCKS_PER_STAGE;
    localparam int COUNT = (FIRST + BLOCKS_PER_STAGE < BLOCKS) ? BLOCKS_PER_STAGE : BLOCKS - FIRST;

    logic [         stage:0][COUNT-1:0][BLOCK-1:0][POSITION_W-1:0] exit_line;
    logic [         stage:0][COUNT-1:0][BLOCK-1:0][     BLOCK-1:0] visit_line;
    logic [  POSITION_W-1:0]                                       entry_position;
    logic [OPTION_BYTES-1:0]                                       entry_reached;
    // The last stage's exit position is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    logic [  POSITION_W-1:0]                                       position;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [OPTION_BYTES-1:0]                                       reached;

    assign exit_line[0]  = block_exit[FIRST+:COUNT];
    assign visit_line[0] = block_visit[FIRST+:COUNT];

    for (genvar delay = 1; delay <= stage; delay++) begin : g_delay
      always_ff @(posedge clk) begin
        exit_line[delay]  <= exit_line[delay-1];
        visit_line[delay] <= visit_line[delay-1];
      end
    end

    if (stage == 0) begin : g_start
      assign entry_position = '0;
      assign entry_reached  = '0;
    end else begin : g_follow
      assign entry_position = g_chain[stage-1].position;
      assign entry_reached  = g_chain[stage-1].reached;
    end

    always_ff @(posedge clk) begin
      logic [  POSITION_W-1:0] walk;
      logic [OPTION_BYTES-1:0] marks;

      walk  = entry_position;
      marks = entry_reached;
      for (int block = 0; block < COUNT; block++) begin
        if (walk < POSITION_W'(BLOCK * (FIRST + block + 1))) begin
          marks[BLOCK*(FIRST+block)+:BLOCK] = visit_line[stage][block][walk[1:0]];
          walk = exit_line[stage][block][walk[1:0]];
        end
      end
      position <= walk;
      reached  <= marks;
    end
  end

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------

  // The last option of each kind wins, so the highest reached byte is taken
  logic   [OPTION_BYTES-1:0] wscale_hits;
  logic   [OPTION_BYTES-1:0] timestamp_hits;
  logic   [OPTION_BYTES-1:0] wscale_pick;
  logic   [OPTION_BYTES-1:0] timestamp_pick;
  carry_t                    last_carry;

  assign last_carry     = carry[CARRY_STAGES-1];
  assign wscale_hits    = g_chain[CHAIN_STAGES-1].reached & last_carry.wscale_here;
  assign timestamp_hits = g_chain[CHAIN_STAGES-1].reached & last_carry.timestamp_here;

  always_comb begin
    for (int position = 0; position < OPTION_BYTES; position++) begin
      wscale_pick[position] = wscale_hits[position] && !(|(wscale_hits >> (position + 1)));
      timestamp_pick[position] = timestamp_hits[position] && !(|(timestamp_hits >> (position + 1)));
    end
  end

  always_ff @(posedge clk) begin
    logic [ 7:0] wscale_raw;
    logic [63:0] timestamp_raw;

    wscale_raw    = '0;
    timestamp_raw = '0;
    for (int position = 0; position + 3 <= OPTION_BYTES; position++) begin
      if (wscale_pick[position]) begin
        wscale_raw |= last_carry.options[position+2];
      end
    end
    for (int position = 0; position + 10 <= OPTION_BYTES; position++) begin
      if (timestamp_pick[position]) begin
        for (int index = 0; index < 8; index++) begin
          timestamp_raw[63-8*index-:8] |= last_carry.options[position+2+index];
        end
      end
    end

    wscale_valid    <= |wscale_hits;
    wscale          <= (wscale_raw > WSCALE_MAX) ? 4'(WSCALE_MAX) : wscale_raw[3:0];
    timestamp_valid <= |timestamp_hits;
    timestamp_value <= timestamp_raw[63:32];
    timestamp_echo  <= timestamp_raw[31:0];
  end

endmodule
