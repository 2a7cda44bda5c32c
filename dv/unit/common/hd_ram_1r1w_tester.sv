// =============================================================================
// hd_ram_1r1w_tester.sv: one- and two-read RAMs against an array model
// =============================================================================

// Random reads and writes, half of them to a small set of hot words, and a
// quarter of reads to the word written in the same cycle, which must return
// the old data. Read data is compared after every read and on every cycle it
// must hold. Words never written are not compared.
module hd_ram_1r1w_tester #(
    parameter  int    WIDTH         = 32,
    parameter  int    DEPTH         = 256,
    parameter  bit    TWO_READS     = 1'b0,
    parameter  int    CYCLES        = 20000,
    parameter  string NAME          = "ram",
    localparam int    ADDRESS_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int    PORTS         = TWO_READS ? 2 : 1
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors,
    output int   compared,
    output int   collisions
);

  localparam int HOT_WORDS = 8;

  logic                     write_enable;
  logic [ADDRESS_WIDTH-1:0] write_address;
  logic [        WIDTH-1:0] write_data;
  logic                     read_enable   [    PORTS];
  logic [ADDRESS_WIDTH-1:0] read_address  [    PORTS];
  logic [        WIDTH-1:0] read_data     [    PORTS];

  logic [        WIDTH-1:0] model_data    [    DEPTH];
  logic                     model_written [    DEPTH];
  logic [        WIDTH-1:0] expected      [    PORTS];
  logic                     expected_known[    PORTS];
  logic [ADDRESS_WIDTH-1:0] hot           [HOT_WORDS];
  int                       cycle;

  if (TWO_READS) begin : g_two
    hd_ram_2r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk           (clk),
        .write_enable  (write_enable),
        .write_address (write_address),
        .write_data    (write_data),
        .read_enable_a (read_enable[0]),
        .read_address_a(read_address[0]),
        .read_data_a   (read_data[0]),
        .read_enable_b (read_enable[PORTS-1]),
        .read_address_b(read_address[PORTS-1]),
        .read_data_b   (read_data[PORTS-1])
    );
  end else begin : g_one
    hd_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk          (clk),
        .write_enable (write_enable),
        .write_address(write_address),
        .write_data   (write_data),
        .read_enable  (read_enable[0]),
        .read_address (read_address[0]),
        .read_data    (read_data[0])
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

  initial begin
    for (int index = 0; index < HOT_WORDS; index++) begin
      hot[index] = ADDRESS_WIDTH'($urandom_range(DEPTH - 1));
    end
    hot[0] = '0;
    hot[1] = ADDRESS_WIDTH'(DEPTH - 1);
    for (int index = 0; index < DEPTH; index++) begin
      model_written[index] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_enable <= 1'b0;
      for (int port = 0; port < PORTS; port++) begin
        read_enable[port]    <= 1'b0;
        read_address[port]   <= '0;
        expected_known[port] <= 1'b0;
      end
      done  <= 1'b0;
      cycle <= 0;
      errors = 0;
      compared = 0;
      collisions = 0;
    end else begin
      logic [ADDRESS_WIDTH-1:0] next_write_address;

      // Output of each port's last read, held since
      for (int port = 0; port < PORTS; port++) begin
        if (expected_known[port]) begin
          compared++;
          if (read_data[port] !== expected[port]) begin
            errors++;
            if (errors <= 10) begin
              $display("ERROR %s port %0d cycle %0d: read %h, expected %h", NAME, port, cycle,
                       read_data[port], expected[port]);
            end
          end
        end
      end

      // Reads take the words before this cycle's write
      for (int port = 0; port < PORTS; port++) begin
        if (read_enable[port]) begin
          expected[port]       <= model_data[read_address[port]];
          expected_known[port] <= model_written[read_address[port]];
          if (write_enable && read_address[port] == write_address && model_written[write_address])
          begin
            collisions++;
          end
        end
      end
      if (write_enable) begin
        model_data[write_address]    = write_data;
        model_written[write_address] = 1'b1;
      end

      // Next cycle's accesses
      next_write_address = random_address();
      cycle         <= cycle + 1;
      write_enable  <= $urandom_range(99) < ((cycle < CYCLES / 4) ? 80 : 50);
      write_address <= next_write_address;
      write_data    <= random_word();
      for (int port = 0; port < PORTS; port++) begin
        read_enable[port]  <= $urandom_range(99) < 60;
        read_address[port] <= ($urandom_range(3) == 0) ? next_write_address : random_address();
      end
      done <= cycle >= CYCLES;
    end
  end

endmodule
