// =============================================================================
// hd_parse_csum_tree.sv: pipelined adder tree of 16-bit words
// =============================================================================

// The sum is plain binary, wide enough never to overflow, and is folded to
// one's complement by the caller. The first stage adds one level after the
// caller's input logic, later stages add two, so the latency is
// hd_parse_pkg::tree_latency(WORDS). Data registers carry no reset.
module hd_parse_csum_tree #(
    parameter  int WORDS  = 32,
    localparam int LEVELS = $clog2(WORDS),
    localparam int SUM_W  = 16 + LEVELS
) (
    input  logic                   clk,
    input  logic [WORDS-1:0][15:0] words,
    output logic [SUM_W-1:0]       sum
);

  if (WORDS != (1 << LEVELS) || LEVELS < 1) begin : g_bad_words
    $error("hd_parse_csum_tree: WORDS must be a power of two of at least 2");
  end

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int COUNT = WORDS >> level;
    localparam int WIDTH = 16 + level;
    localparam bit REGISTERED = (level % 2 == 1) || (level == LEVELS);

    logic [2*COUNT-1:0][WIDTH-2:0] below;
    logic [  COUNT-1:0][WIDTH-1:0] node;
    logic [  COUNT-1:0][WIDTH-1:0] node_sum;

    if (level == 1) begin : g_leaves
      assign below = words;
    end else begin : g_inner
      assign below = g_level[level-1].node;
    end

    always_comb begin
      for (int index = 0; index < COUNT; index++) begin
        node_sum[index] = WIDTH'(below[2*index]) + WIDTH'(below[2*index+1]);
      end
    end

    if (REGISTERED) begin : g_register
      always_ff @(posedge clk) begin
        node <= node_sum;
      end
    end else begin : g_wire
      assign node = node_sum;
    end
  end

  assign sum = g_level[LEVELS].node[0];

endmodule
