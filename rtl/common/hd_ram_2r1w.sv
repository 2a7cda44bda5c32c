// =============================================================================
// hd_ram_2r1w.sv: RAM with two read ports and one write port
// =============================================================================

// A flop array has two read muxes. A larger array is two copies that share the
// write port. A read of the address written in the same cycle returns the old
// data on either port.
module hd_ram_2r1w #(
    parameter  int WIDTH         = 32,
    parameter  int DEPTH         = 256,
    parameter  int FLOP_MAX_BITS = 4096,
    localparam int ADDRESS_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                     clk,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] write_address,
    input  logic [        WIDTH-1:0] write_data,
    input  logic                     read_enable_a,
    input  logic [ADDRESS_WIDTH-1:0] read_address_a,
    output logic [        WIDTH-1:0] read_data_a,
    input  logic                     read_enable_b,
    input  logic [ADDRESS_WIDTH-1:0] read_address_b,
    output logic [        WIDTH-1:0] read_data_b
);

  // A read past a depth that is not a power of two is dropped
  localparam bit WHOLE_DEPTH = DEPTH == (1 << ADDRESS_WIDTH);

  if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory[write_address] <= write_data;
      end
      if (read_enable_a) begin
        if (WHOLE_DEPTH || read_address_a < ADDRESS_WIDTH'(DEPTH)) begin
          read_data_a <= memory[read_address_a];
        end
      end
      if (read_enable_b) begin
        if (WHOLE_DEPTH || read_address_b < ADDRESS_WIDTH'(DEPTH)) begin
          read_data_b <= memory[read_address_b];
        end
      end
    end
  end else begin : g_copies
    hd_ram_1r1w #(
        .WIDTH        (WIDTH),
        .DEPTH        (DEPTH),
        .FLOP_MAX_BITS(FLOP_MAX_BITS)
    ) u_copy_a (
        .clk          (clk),
        .write_enable (write_enable),
        .write_address(write_address),
        .write_data   (write_data),
        .read_enable  (read_enable_a),
        .read_address (read_address_a),
        .read_data    (read_data_a)
    );

    hd_ram_1r1w #(
        .WIDTH        (WIDTH),
        .DEPTH        (DEPTH),
        .FLOP_MAX_BITS(FLOP_MAX_BITS)
    ) u_copy_b (
        .clk          (clk),
        .write_enable (write_enable),
        .write_address(write_address),
        .write_data   (write_data),
        .read_enable  (read_enable_b),
        .read_address (read_address_b),
        .read_data    (read_data_b)
    );
  end

endmodule
