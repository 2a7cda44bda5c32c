// =============================================================================
// hd_ram_array_flops.sv: flop RAM array for the write-queue proof
// =============================================================================

// Stands in for the macro-tiled array with the same ports and timing. Read
// data holds until the next read, as the macros' does.
module hd_ram_array #(
    parameter  int WIDTH         = 32,
    parameter  int DEPTH         = 1024,
    parameter  int MASK_WIDTH    = 1,
    parameter  bit SINGLE_PORT   = 1'b0,
    localparam int ADDRESS_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                     clk,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] write_address,
    input  logic [        WIDTH-1:0] write_data,
    input  logic [   MASK_WIDTH-1:0] write_mask,
    input  logic                     read_enable,
    input  logic [ADDRESS_WIDTH-1:0] read_address,
    output logic [        WIDTH-1:0] read_data
);

  localparam int LANE_W = WIDTH / MASK_WIDTH;

  logic [DEPTH-1:0][WIDTH-1:0] words;

  always_ff @(posedge clk) begin
    if (write_enable) begin
      for (int lane = 0; lane < MASK_WIDTH; lane++) begin
        if (write_mask[lane]) begin
          words[write_address][LANE_W*lane+:LANE_W] <= write_data[LANE_W*lane+:LANE_W];
        end
      end
    end
    if (read_enable) begin
      read_data <= words[read_address];
    end
  end

endmodule
