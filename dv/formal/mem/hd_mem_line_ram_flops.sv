// =============================================================================
// hd_mem_line_ram_flops.sv: flop line RAM for the write-queue proof
// =============================================================================

// Stands in for the macro-backed line RAM with the same ports and timing, so
// the proof can read every word. A read of the word written at the same edge
// returns the old word.
module hd_mem_line_ram #(
    parameter  int WIDTH         = 576,
    parameter  int DEPTH         = 128,
    localparam int ADDRESS_WIDTH = $clog2(DEPTH)
) (
    input  logic                     clk,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] write_address,
    input  logic [        WIDTH-1:0] write_data,
    input  logic [        WIDTH-1:0] write_mask,
    input  logic                     read_enable_a,
    input  logic [ADDRESS_WIDTH-1:0] read_address_a,
    output logic [        WIDTH-1:0] read_data_a,
    input  logic                     read_enable_b,
    input  logic [ADDRESS_WIDTH-1:0] read_address_b,
    output logic [        WIDTH-1:0] read_data_b
);

  logic [DEPTH-1:0][WIDTH-1:0] words;

  always_ff @(posedge clk) begin
    if (write_enable) begin
      words[write_address] <= (words[write_address] & ~write_mask) | (write_data & write_mask);
    end
    if (read_enable_a) begin
      read_data_a <= words[read_address_a];
    end
    if (read_enable_b) begin
      read_data_b <= words[read_address_b];
    end
  end

endmodule
