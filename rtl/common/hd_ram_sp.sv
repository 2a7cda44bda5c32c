// =============================================================================
// hd_ram_sp.sv: single-port RAM with one-cycle read
// =============================================================================

// An array of up to FLOP_MAX_BITS bits is built from flops, a larger one from
// macros. Read data holds until the next read.
module hd_ram_sp #(
    parameter  int WIDTH         = 32,
    parameter  int DEPTH         = 256,
    parameter  int FLOP_MAX_BITS = 4096,
    localparam int ADDRESS_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write,
    input  logic [ADDRESS_WIDTH-1:0] address,
    input  logic [        WIDTH-1:0] write_data,
    output logic [        WIDTH-1:0] read_data
);

  // A read past a depth that is not a power of two is dropped
  localparam bit WHOLE_DEPTH = DEPTH == (1 << ADDRESS_WIDTH);

  if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (enable && write) begin
        memory[address] <= write_data;
      end
      if (enable && !write) begin
        if (WHOLE_DEPTH || address < ADDRESS_WIDTH'(DEPTH)) begin
          read_data <= memory[address];
        end
      end
    end
  end else begin : g_macros
    hd_ram_array #(
        .WIDTH      (WIDTH),
        .DEPTH      (DEPTH),
        .MASK_WIDTH (1),
        .SINGLE_PORT(1'b1)
    ) u_array (
        .clk          (clk),
        .write_enable (enable && write),
        .write_address(address),
        .write_data   (write_data),
        .write_mask   (1'b1),
        .read_enable  (enable && !write),
        .read_address (address),
        .read_data    (read_data)
    );
  end

endmodule
