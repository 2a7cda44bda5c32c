// =============================================================================
// hd_ram_sp_chk.sv: single-port RAM checker against a shadow copy
// =============================================================================

// The shadow keeps the lanes written so far, and only those lanes of a read
// are compared. The expected word is held between reads, because the read
// data must hold too.
module hd_ram_sp_chk #(
    parameter  int WIDTH         = 32,
    parameter  int DEPTH         = 256,
    parameter  int MASK_WIDTH    = 1,
    localparam int ADDRESS_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                     clk,
    input logic                     enable,
    input logic                     write,
    input logic [ADDRESS_WIDTH-1:0] address,
    input logic [        WIDTH-1:0] write_data,
    input logic [   MASK_WIDTH-1:0] write_mask,
    input logic [        WIDTH-1:0] read_data
);

  localparam int LANE_WIDTH = WIDTH / MASK_WIDTH;

  logic [WIDTH-1:0] shadow_data   [logic [ADDRESS_WIDTH-1:0]];
  logic [WIDTH-1:0] shadow_written[logic [ADDRESS_WIDTH-1:0]];
  logic [WIDTH-1:0] expected;
  logic [WIDTH-1:0] expected_known;
  logic [WIDTH-1:0] lane_bits;

  initial expected_known = '0;

  always_comb begin
    for (int lane = 0; lane < MASK_WIDTH; lane++) begin
      lane_bits[lane*LANE_WIDTH+:LANE_WIDTH] = {LANE_WIDTH{write_mask[lane]}};
    end
  end

  always @(posedge clk) begin
    if (enable === 1'b1 && write === 1'b0) begin
      if (shadow_data.exists(address)) begin
        expected       <= shadow_data[address];
        expected_known <= shadow_written[address];
      end else begin
        expected_known <= '0;
      end
    end
    // An associative array takes no nonblocking write, and a read never
    // shares an edge with a write
    /* verilator lint_off BLKSEQ */
    if (enable === 1'b1 && write === 1'b1) begin
      if (shadow_data.exists(address)) begin
        shadow_data[address]    = (shadow_data[address] & ~lane_bits) | (write_data & lane_bits);
        shadow_written[address] = shadow_written[address] | lane_bits;
      end else begin
        shadow_data[address]    = write_data & lane_bits;
        shadow_written[address] = lane_bits;
      end
    end
    /* verilator lint_on BLKSEQ */
  end

  a_control_known :
  assert property (@(posedge clk) enable |-> !$isunknown({write, address}))
  else $error("write or address unknown while enabled");

  a_read_data :
  assert property (@(posedge clk) ((read_data ^ expected) & expected_known) == '0)
  else $error("read data %h, expected %h in bits %h", read_data, expected, expected_known);

endmodule

bind hd_ram_sp hd_ram_sp_chk #(
    .WIDTH     (WIDTH),
    .DEPTH     (DEPTH),
    .MASK_WIDTH(1)
) u_ram_sp_chk (
    .clk       (clk),
    .enable    (enable),
    .write     (write),
    .address   (address),
    .write_data(write_data),
    .write_mask(1'b1),
    .read_data (read_data)
);

bind hd_ram_sp_wmask hd_ram_sp_chk #(
    .WIDTH     (WIDTH),
    .DEPTH     (DEPTH),
    .MASK_WIDTH(MASK_WIDTH)
) u_ram_sp_chk (
    .clk       (clk),
    .enable    (enable),
    .write     (write),
    .address   (address),
    .write_data(write_data),
    .write_mask(write_mask),
    .read_data (read_data)
);
