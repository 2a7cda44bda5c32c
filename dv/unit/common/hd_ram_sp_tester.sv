// =============================================================================
// hd_ram_sp_tester.sv: single-port RAM against an array model
// =============================================================================

// Random reads and masked writes, half of them to a small set of hot words.
// Read data is compared after every read and on every cycle it must hold.
// Bits never written are not compared, because the RAM starts random.
module hd_ram_sp_tester #(
    parameter  int    WIDTH         = 32,
    parameter  int    DEPTH         = 256,
    parameter  int    MASK_WIDTH    = 1,
    parameter  bit    MASKED        = 1'b0,
    parameter  int    CYCLES        = 20000,
    parameter  string NAME          = "ram",
    localparam int    ADDRESS_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors,
    output int   compared
);

  localparam int LANE_WIDTH = WIDTH / MASK_WIDTH;
  localparam int HOT_WORDS = 8;

  logic                     enable;
  logic                     write;
  logic [ADDRESS_WIDTH-1:0] address;
  logic [        WIDTH-1:0] write_data;
  logic [   MASK_WIDTH-1:0] write_mask;
  logic [        WIDTH-1:0] read_data;

  logic [        WIDTH-1:0] model_data     [    DEPTH];
  logic [        WIDTH-1:0] model_written  [    DEPTH];
  logic [        WIDTH-1:0] expected;
  logic [        WIDTH-1:0] expected_known;
  logic [ADDRESS_WIDTH-1:0] hot            [HOT_WORDS];
  int                       cycle;

  if (MASKED) begin : g_masked
    hd_ram_sp_wmask #(
        .WIDTH     (WIDTH),
        .DEPTH     (DEPTH),
        .MASK_WIDTH(MASK_WIDTH)
    ) u_dut (
        .clk       (clk),
        .enable    (enable),
        .write     (write),
        .address   (address),
        .write_data(write_data),
        .write_mask(write_mask),
        .read_data (read_data)
    );
  end else begin : g_plain
    hd_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk       (clk),
        .enable    (enable),
        .write     (write),
        .address   (address),
        .write_data(write_data),
        .read_data (read_data)
    );
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    logic [31:0] chunk;
    for (int position = 0; position < WIDTH; position++) begin
      if (position % 32 == 0) begin
        chunk = $urandom();
      end
      word[position] = chunk[position%32];
    end
    return word;
  endfunction

  function automatic logic [ADDRESS_WIDTH-1:0] random_address();
    if ($urandom_range(1) == 0) begin
      return hot[$urandom_range(HOT_WORDS-1)];
    end
    return ADDRESS_WIDTH'($urandom_range(DEPTH - 1));
  endfunction

  function automatic logic [WIDTH-1:0] lane_bits(logic [MASK_WIDTH-1:0] mask);
    logic [WIDTH-1:0] bits;
    for (int lane = 0; lane < MASK_WIDTH; lane++) begin
      bits[lane*LANE_WIDTH+:LANE_WIDTH] = {LANE_WIDTH{mask[lane]}};
    end
    return bits;
  endfunction

  initial begin
    for (int index = 0; index < HOT_WORDS; index++) begin
      hot[index] = ADDRESS_WIDTH'($urandom_range(DEPTH - 1));
    end
    hot[0] = '0;
    hot[1] = ADDRESS_WIDTH'(DEPTH - 1);
    for (int index = 0; index < DEPTH; index++) begin
      model_written[index] = '0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      enable         <= 1'b0;
      write          <= 1'b0;
      address        <= '0;
      write_data     <= '0;
      write_mask     <= '0;
      expected_known <= '0;
      done           <= 1'b0;
      cycle          <= 0;
      errors   = 0;
      compared = 0;
    end else begin
      logic [WIDTH-1:0] bits;

      // Output of the last read, held since
      if (((read_data ^ expected) & expected_known) != '0) begin
        errors++;
        if (errors <= 10) begin
          $display("ERROR %s cycle %0d: read %h, expected %h in bits %h", NAME, cycle, read_data,
                   expected, expected_known);
        end
      end
      if (expected_known != '0) begin
        compared++;
      end

      // Model of this cycle's access
      if (enable && !write) begin
        expected       <= model_data[address];
        expected_known <= model_written[address];
      end
      if (enable && write) begin
        bits = MASKED ? lane_bits(write_mask) : '1;
        model_data[address]    = (model_data[address] & ~bits) | (write_data & bits);
        model_written[address] = model_written[address] | bits;
      end

      // Next access: writes first fill the RAM, then mix with reads
      cycle      <= cycle + 1;
      enable     <= $urandom_range(99) < 70;
      write      <= $urandom_range(99) < ((cycle < CYCLES / 4) ? 70 : 40);
      address    <= random_address();
      write_data <= random_word();
      write_mask <= MASK_WIDTH'({$urandom(), $urandom()});
      done       <= cycle >= CYCLES;
    end
  end

endmodule
