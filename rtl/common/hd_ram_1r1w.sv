// =============================================================================
// hd_ram_1r1w.sv: RAM with one read and one write port
// =============================================================================

// A read of the address written in the same cycle returns the old data. An
// array of up to FLOP_MAX_BITS bits is built from flops, a larger one from the
// register file macros. Read data holds until the next read.
module hd_ram_1r1w #(
    parameter  int WIDTH         = 32,
    parameter  int DEPTH         = 256,
    parameter  int FLOP_MAX_BITS = 4096,
    localparam int ADDRESS_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                     clk,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] write_address,
    input  logic [        WIDTH-1:0] write_data,
    input  logic                     read_enable,
    input  logic [ADDRESS_WIDTH-1:0] read_address,
    output logic [        WIDTH-1:0] read_data
);

  // A read past a depth that is not a power of two is dropped
  localparam bit WHOLE_DEPTH = DEPTH == (1 << ADDRESS_WIDTH);

  if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory[write_address] <= write_data;
      end
      if (read_enable) begin
        if (WHOLE_DEPTH || read_address < ADDRESS_WIDTH'(DEPTH)) begin
          read_data <= memory[read_address];
        end
      end
    end
  end else begin : g_macros
    hd_ram_array #(
        .WIDTH      (WIDTH),
        .DEPTH      (DEPTH),
        .MASK_WIDTH (1),
        .SINGLE_PORT(1'b0)
    ) u_array (
        .clk          (clk),
        .write_enable (write_enable),
        .write_address(write_address),
        .write_data   (write_data),
        .write_mask   (1'b1),
        .read_enable  (read_enable),
        .read_address (read_address),
        .read_data    (read_data)
    );
  end

endmodule
