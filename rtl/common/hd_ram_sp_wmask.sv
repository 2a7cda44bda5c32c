// =============================================================================
// hd_ram_sp_wmask.sv: single-port RAM with a lane write mask
// =============================================================================

// Each mask bit enables the write of one lane of WIDTH / MASK_WIDTH bits. The
// macros have no lane mask of their own, so a large array gives each lane its
// own one-port columns, or uses the bit mask of the register file macros,
// whichever places smaller. Read data holds until the next read.
module hd_ram_sp_wmask #(
    parameter  int WIDTH         = 64,
    parameter  int DEPTH         = 256,
    parameter  int MASK_WIDTH    = 8,
    parameter  int FLOP_MAX_BITS = 4096,
    localparam int ADDRESS_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write,
    input  logic [ADDRESS_WIDTH-1:0] address,
    input  logic [        WIDTH-1:0] write_data,
    input  logic [   MASK_WIDTH-1:0] write_mask,
    output logic [        WIDTH-1:0] read_data
);

  localparam int LANE_WIDTH = WIDTH / MASK_WIDTH;

  if (WIDTH % MASK_WIDTH != 0) begin : g_bad_mask
    $error("hd_ram_sp_wmask: WIDTH must be a multiple of MASK_WIDTH");
  end

  // A read past a depth that is not a power of two is dropped
  localparam bit WHOLE_DEPTH = DEPTH == (1 << ADDRESS_WIDTH);

  if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      for (int lane = 0; lane < MASK_WIDTH; lane++) begin
        if (enable && write && write_mask[lane]) begin
          memory[address][lane*LANE_WIDTH+:LANE_WIDTH] <= write_data[lane*LANE_WIDTH+:LANE_WIDTH];
        end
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
        .MASK_WIDTH (MASK_WIDTH),
        .SINGLE_PORT(1'b1)
    ) u_array (
        .clk          (clk),
        .write_enable (enable && write),
        .write_address(address),
        .write_data   (write_data),
        .write_mask   (write_mask),
        .read_enable  (enable && !write),
        .read_address (address),
        .read_data    (read_data)
    );
  end

endmodule
