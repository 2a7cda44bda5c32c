// =============================================================================
// hd_fifo_ram.sv: RAM FIFO with a two-entry output stage
// =============================================================================

// Entries wait in the RAM and move to a two-entry output stage, which hides
// the read cycle. A read is issued only when the stage will have room for its
// data, so one entry can move every cycle. A push that finds the RAM empty
// and no read in flight goes straight to the stage. in_ready is a register
// and is high during reset.
//
// With PAIRED set, two entries share a RAM word. An even entry waits in a
// holding register and is written with its odd partner. A narrow FIFO on
// register files then needs no write mask, which the pointer would otherwise
// drive on every macro bit.
module hd_fifo_ram #(
    parameter  int WIDTH         = 32,
    parameter  int DEPTH         = 1024,
    parameter  bit PAIRED        = 1'b0,
    localparam int COUNT_WIDTH   = $clog2(DEPTH + 1),
    localparam int RING          = PAIRED ? DEPTH + DEPTH % 2 : DEPTH,
    localparam int POINTER_WIDTH = (RING > 1) ? $clog2(RING) : 1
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

  localparam logic [POINTER_WIDTH-1:0] LAST = POINTER_WIDTH'(RING - 1);

  logic                     push;
  logic                     pop;
  logic [  COUNT_WIDTH-1:0] count_next;

  logic [POINTER_WIDTH-1:0] write_pointer;
  logic [POINTER_WIDTH-1:0] read_pointer;
  logic [  COUNT_WIDTH-1:0] ram_count;
  logic                     ram_write;
  logic                     ram_read;
  logic                     read_pending;
  logic [        WIDTH-1:0] ram_read_data;

  logic [        WIDTH-1:0] stage_data    [2];
  logic                     stage_head;
  logic [              1:0] stage_count;
  logic [              1:0] stage_kept;
  logic                     stage_write;
  logic                     stage_slot;
  logic                     bypass;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign count_next = count + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);

  // ---------------------------------------------------------------------------
  // Entry routing
  // ---------------------------------------------------------------------------

  assign stage_kept = stage_count - 2'(pop);
  assign bypass = push && (ram_count == '0) && !read_pending && (stage_kept != 2'd2);
  assign ram_write = push && !bypass;
  assign ram_read = (ram_count != '0) && (stage_kept + 2'(read_pending) < 2'd2);

  // The stage takes returning read data or a bypassed push, never both
  assign stage_write = read_pending || bypass;
  assign stage_slot = (stage_head ^ pop) ^ (stage_kept != 2'd0);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      ram_count     <= '0;
      read_pending  <= 1'b0;
      stage_head    <= 1'b0;
      stage_count   <= 2'd0;
      count         <= '0;
      in_ready      <= 1'b1;
    end else begin
      if (ram_write) begin
        write_pointer <= (write_pointer == LAST) ? '0 : write_pointer + 1'b1;
      end
      if (ram_read) begin
        read_pointer <= (read_pointer == LAST) ? '0 : read_pointer + 1'b1;
      end
      ram_count    <= ram_count + COUNT_WIDTH'(ram_write) - COUNT_WIDTH'(ram_read);
      read_pending <= ram_read;
      stage_head   <= stage_head ^ pop;
      stage_count  <= stage_kept + 2'(stage_write);
      count        <= count_next;
      in_ready     <= count_next != COUNT_WIDTH'(DEPTH);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_write) begin
      stage_data[stage_slot] <= read_pending ? ram_read_data : in_data;
    end
  end

  assign out_valid = stage_count != 2'd0;
  assign out_data  = stage_data[stage_head];

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  if (PAIRED) begin : g_paired
    localparam int WORDS = RING / 2;
    localparam int WORD_WIDTH = (WORDS > 1) ? $clog2(WORDS) : 1;

    logic [     WIDTH-1:0] held;
    logic                  held_read;
    logic                  held_read_q;
    logic                  odd_read_q;
    logic                  word_write;
    logic [WORD_WIDTH-1:0] write_word;
    logic [WORD_WIDTH-1:0] read_word;
    logic [   2*WIDTH-1:0] word_read_data;

    if (WORDS > 1) begin : g_words
      assign write_word = write_pointer[POINTER_WIDTH-1:1];
      assign read_word  = read_pointer[POINTER_WIDTH-1:1];
    end else begin : g_one_word
      assign write_word = '0;
      assign read_word  = '0;
    end

    // The entry read is still held when it is the only one left and the write
    // pointer sits on its partner.
    assign word_write = ram_write && write_pointer[0];
    assign held_read  = (ram_count == COUNT_WIDTH'(1)) && write_pointer[0];

    always_ff @(posedge clk) begin
      if (ram_write && !write_pointer[0]) begin
        held <= in_data;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_read_q <= 1'b0;
        odd_read_q  <= 1'b0;
      end else if (ram_read) begin
        held_read_q <= held_read;
        odd_read_q  <= read_pointer[0];
      end
    end

    // A word write can meet a read of its own word only for the even entry,
    // which is then taken from the holding register
    hd_ram_1r1w #(
        .WIDTH(2 * WIDTH),
        .DEPTH(WORDS)
    ) u_ram (
        .clk          (clk),
        .write_enable (word_write),
        .write_address(write_word),
        .write_data   ({in_data, held}),
        .read_enable  (ram_read),
        .read_address (read_word),
        .read_data    (word_read_data)
    );

    always_comb begin
      if (held_read_q) begin
        ram_read_data = held;
      end else if (odd_read_q) begin
        ram_read_data = word_read_data[2*WIDTH-1:WIDTH];
      end else begin
        ram_read_data = word_read_data[WIDTH-1:0];
      end
    end
  end else begin : g_single
    // A write never hits the entry being read, because a push needs a free entry
    hd_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk          (clk),
        .write_enable (ram_write),
        .write_address(write_pointer),
        .write_data   (in_data),
        .read_enable  (ram_read),
        .read_address (read_pointer),
        .read_data    (ram_read_data)
    );
  end

endmodule
