// =============================================================================
// hd_fifo.sv: flop FIFO with first-word fall-through
// =============================================================================

// in_ready is a register, so it stays low in the cycle that a full FIFO is
// popped. It is high during reset to accept in the first cycle after.
module hd_fifo #(
    parameter  int WIDTH         = 32,
    parameter  int DEPTH         = 4,
    localparam int COUNT_WIDTH   = $clog2(DEPTH + 1),
    localparam int POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    output logic                   in_ready,
    input  logic [      WIDTH-1:0] in_data,
    output logic                   out_valid,
    input  logic                   out_ready,
    output logic [      WIDTH-1:0] out_data,
    output logic [COUNT_WIDTH-1:0] count
);

  localparam logic [POINTER_WIDTH-1:0] LAST = POINTER_WIDTH'(DEPTH - 1);
  localparam bit WHOLE_DEPTH = DEPTH == (1 << POINTER_WIDTH);

  logic [        DEPTH-1:0][WIDTH-1:0] storage;
  logic [POINTER_WIDTH-1:0]            write_pointer;
  logic [POINTER_WIDTH-1:0]            read_pointer;
  logic [  COUNT_WIDTH-1:0]            count_next;
  logic                                push;
  logic                                pop;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign count_next = count + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);

  // Pointers and flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      count         <= '0;
      in_ready      <= 1'b1;
      out_valid     <= 1'b0;
    end else begin
      if (push) begin
        write_pointer <= (write_pointer == LAST) ? '0 : write_pointer + 1'b1;
      end
      if (pop) begin
        read_pointer <= (read_pointer == LAST) ? '0 : read_pointer + 1'b1;
      end
      count     <= count_next;
      in_ready  <= count_next != COUNT_WIDTH'(DEPTH);
      out_valid <= count_next != '0;
    end
  end

  // Storage, one register per entry so that synthesis never maps it to a RAM
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    always_ff @(posedge clk) begin
      if (push && (write_pointer == POINTER_WIDTH'(entry))) begin
        storage[entry] <= in_data;
      end
    end
  end

  // A pointer past a depth that is not a power of two never occurs
  always_comb begin
    out_data = '0;
    if (WHOLE_DEPTH || read_pointer <= LAST) begin
      out_data = storage[read_pointer];
    end
  end

endmodule
