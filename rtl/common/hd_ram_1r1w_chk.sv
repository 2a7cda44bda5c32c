// =============================================================================
// hd_ram_1r1w_chk.sv: RAM read port checker against a shadow copy
// =============================================================================

// A read of the address written at the same edge must return the old data.
// The shadow keeps only the words written so far, and a read of any other
// word is not compared. The expected word is held between reads, because the
// read data must hold too.
module hd_ram_1r1w_chk #(
    parameter  int WIDTH         = 32,
    parameter  int DEPTH         = 256,
    localparam int ADDRESS_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                     clk,
    input logic                     write_enable,
    input logic [ADDRESS_WIDTH-1:0] write_address,
    input logic [        WIDTH-1:0] write_data,
    input logic                     read_enable,
    input logic [ADDRESS_WIDTH-1:0] read_address,
    input logic [        WIDTH-1:0] read_data
);

  logic [WIDTH-1:0] shadow         [logic [ADDRESS_WIDTH-1:0]];
  logic [WIDTH-1:0] expected;
  logic             expected_known;

  initial expected_known = 1'b0;

  always @(posedge clk) begin
    if (read_enable === 1'b1) begin
      expected_known <= shadow.exists(read_address);
      if (shadow.exists(read_address)) begin
        expected <= shadow[read_address];
      end
    end
    // An associative array takes no nonblocking write, and the read above
    // has already taken the old word
    /* verilator lint_off BLKSEQ */
    if (write_enable === 1'b1) begin
      shadow[write_address] = write_data;
    end
    /* verilator lint_on BLKSEQ */
  end

  a_read_data :
  assert property (@(posedge clk) expected_known |-> read_data == expected)
  else $error("read data %h, expected %h", read_data, expected);

endmodule

bind hd_ram_1r1w hd_ram_1r1w_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_ram_1r1w_chk (
    .clk          (clk),
    .write_enable (write_enable),
    .write_address(write_address),
    .write_data   (write_data),
    .read_enable  (read_enable),
    .read_address (read_address),
    .read_data    (read_data)
);

bind hd_ram_2r1w hd_ram_1r1w_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_ram_2r1w_a_chk (
    .clk          (clk),
    .write_enable (write_enable),
    .write_address(write_address),
    .write_data   (write_data),
    .read_enable  (read_enable_a),
    .read_address (read_address_a),
    .read_data    (read_data_a)
);

bind hd_ram_2r1w hd_ram_1r1w_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_ram_2r1w_b_chk (
    .clk          (clk),
    .write_enable (write_enable),
    .write_address(write_address),
    .write_data   (write_data),
    .read_enable  (read_enable_b),
    .read_address (read_address_b),
    .read_data    (read_data_b)
);
