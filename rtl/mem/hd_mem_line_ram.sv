// =============================================================================
// hd_mem_line_ram.sv: bit-masked line RAM with two read ports
// =============================================================================

// Two copies share the write port. A read of the word written at the same
// edge returns the old word on either port.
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

  hd_ram_array #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .MASK_WIDTH (WIDTH),
      .SINGLE_PORT(1'b0)
  ) u_copy_a (
      .clk          (clk),
      .write_enable (write_enable),
      .write_address(write_address),
      .write_data   (write_data),
      .write_mask   (write_mask),
      .read_enable  (read_enable_a),
      .read_address (read_address_a),
      .read_data    (read_data_a)
  );

  hd_ram_array #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .MASK_WIDTH (WIDTH),
      .SINGLE_PORT(1'b0)
  ) u_copy_b (
      .clk          (clk),
      .write_enable (write_enable),
      .write_address(write_address),
      .write_data   (write_data),
      .write_mask   (write_mask),
      .read_enable  (read_enable_b),
      .read_address (read_address_b),
      .read_data    (read_data_b)
  );

endmodule
