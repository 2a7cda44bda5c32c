// =============================================================================
// hd_ram_array.sv: RAM tiled from the platform's memory macros
// =============================================================================

// The macro is chosen at elaboration for the lowest placed footprint. A tile's
// cost is its LEF outline grown by the 2 um placement halo, plus 100 um2 for
// its share of decode, output mux and routing, which keeps very small macros
// from winning on a few percent of area. One-port macros are used only for a
// single-port array. The register file macros serve both kinds and carry the
// bit write mask. Each one-port column holds bits of one mask lane only, so a
// lane write enables just the columns of its lane.
//
// A narrow array on register files packs a power-of-two number of words into
// each macro word (the fold) and writes one of them through the bit mask.
//
// The row and slot that were read are registered and select the read data
// after the macros, so the read latency stays at one cycle. The macros hold
// their read data until their next read, so read_data holds as well.
module hd_ram_array #(
    parameter  int WIDTH         = 32,
    parameter  int DEPTH         = 1024,
    parameter  int MASK_WIDTH    = 1,
    parameter  bit SINGLE_PORT   = 1'b0,
    localparam int ADDRESS_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                     clk,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] write_address,
    input  logic [        WIDTH-1:0] write_data,
    input  logic [   MASK_WIDTH-1:0] write_mask,
    input  logic                     read_enable,
    input  logic [ADDRESS_WIDTH-1:0] read_address,
    output logic [        WIDTH-1:0] read_data
);

  // ---------------------------------------------------------------------------
  // Macro table
  // ---------------------------------------------------------------------------

  typedef enum int {
    RAM7_64X21,
    RAM_64X20,
    RAM_64X22,
    RAM7_64X25,
    RAM7_64X28,
    RAM7_64X256,
    RAM_32X46,
    RAM7_128X64,
    RAM7_256X32,
    RAM7_256X34,
    RAM_256X64,
    RAM_256X128,
    RAM7_256X256,
    RAM_512X8,
    RAM7_2048X39,
    REGFILE_32X46,
    REGFILE_64X64,
    REGFILE_128X64,
    MACRO_KINDS
  } macro_kind_e;

  // Footprint in units of 0.01 um2
  typedef struct packed {
    int depth;
    int width;
    int footprint;
    bit regfile;
  } macro_shape_t;

  localparam longint TILE_OVERHEAD = 10000;

  function automatic macro_shape_t macro_shape(macro_kind_e kind);
    case (kind)
      RAM7_64X21:    return '{depth: 64, width: 21, footprint: 14455, regfile: 1'b0};
      RAM_64X20:     return '{depth: 64, width: 20, footprint: 14166, regfile: 1'b0};
      RAM_64X22:     return '{depth: 64, width: 22, footprint: 15033, regfile: 1'b0};
      RAM7_64X25:    return '{depth: 64, width: 25, footprint: 17110, regfile: 1'b0};
      RAM7_64X28:    return '{depth: 64, width: 28, footprint: 18630, regfile: 1'b0};
      RAM7_64X256:   return '{depth: 64, width: 256, footprint: 189230, regfile: 1'b0};
      RAM_32X46:     return '{depth: 32, width: 46, footprint: 15322, regfile: 1'b0};
      RAM7_128X64:   return '{depth: 128, width: 64, footprint: 53043, regfile: 1'b0};
      RAM7_256X32:   return '{depth: 256, width: 32, footprint: 56856, regfile: 1'b0};
      RAM7_256X34:   return '{depth: 256, width: 34, footprint: 59478, regfile: 1'b0};
      RAM_256X64:    return '{depth: 256, width: 64, footprint: 95312, regfile: 1'b0};
      RAM_256X128:   return '{depth: 256, width: 128, footprint: 182336, regfile: 1'b0};
      RAM7_256X256:  return '{depth: 256, width: 256, footprint: 327800, regfile: 1'b0};
      RAM_512X8:     return '{depth: 512, width: 8, footprint: 37628, regfile: 1'b0};
      RAM7_2048X39:  return '{depth: 2048, width: 39, footprint: 415070, regfile: 1'b0};
      REGFILE_32X46: return '{depth: 32, width: 46, footprint: 20966, regfile: 1'b1};
      REGFILE_64X64: return '{depth: 64, width: 64, footprint: 39552, regfile: 1'b1};
      default:       return '{depth: 128, width: 64, footprint: 46474, regfile: 1'b1};
    endcase
  endfunction

  function automatic int lanes_of(bit regfile);
    return regfile ? 1 : MASK_WIDTH;
  endfunction

  // Words per macro word: a power of two, with the register file's bit mask
  function automatic int fold_limit(int macro_width, bit regfile);
    int fold = 1;
    while (regfile && 2 * fold * WIDTH <= macro_width) begin
      fold = 2 * fold;
    end
    return fold;
  endfunction

  function automatic int columns_of(int macro_width, bit regfile, int fold);
    int lanes = lanes_of(regfile);
    return (fold > 1) ? 1 : lanes * ((WIDTH / lanes + macro_width - 1) / macro_width);
  endfunction

  function automatic int rows_of(int macro_depth, int fold);
    return (DEPTH + macro_depth * fold - 1) / (macro_depth * fold);
  endfunction

  function automatic longint cost_of(macro_shape_t shape, int fold);
    return longint'(columns_of(shape.width, shape.regfile, fold)) *
        longint'(rows_of(shape.depth, fold)) * (longint'(shape.footprint) + TILE_OVERHEAD);
  endfunction

  typedef struct packed {
    int kind;
    int fold;
  } macro_choice_t;

  function automatic macro_choice_t best_choice();
    macro_choice_t best = '{kind: REGFILE_128X64, fold: 1};
    longint best_cost = cost_of(macro_shape(REGFILE_128X64), 1);
    for (int kind = 0; kind < MACRO_KINDS; kind++) begin
      macro_shape_t shape = macro_shape(macro_kind_e'(kind));
      if (shape.regfile || SINGLE_PORT) begin
        for (int fold = 1; fold <= fold_limit(shape.width, shape.regfile); fold = 2 * fold) begin
          if (cost_of(shape, fold) < best_cost) begin
            best_cost = cost_of(shape, fold);
            best = '{kind: kind, fold: fold};
          end
        end
      end
    end
    return best;
  endfunction

  // ---------------------------------------------------------------------------
  // Tiling
  // ---------------------------------------------------------------------------

  localparam macro_choice_t CHOICE = best_choice();
  localparam macro_kind_e KIND = macro_kind_e'(CHOICE.kind);
  localparam macro_shape_t SHAPE = macro_shape(KIND);
  localparam int FOLD = CHOICE.fold;
  localparam int MACRO_DEPTH = SHAPE.depth;
  localparam int MACRO_WIDTH = SHAPE.width;
  localparam int MACRO_ADDRESS_WIDTH = $clog2(MACRO_DEPTH);
  localparam int LANES = lanes_of(SHAPE.regfile);
  localparam int LANE_WIDTH = WIDTH / LANES;
  localparam int MASK_LANE_WIDTH = WIDTH / MASK_WIDTH;
  localparam int COLUMNS = columns_of(SHAPE.width, SHAPE.regfile, FOLD);
  localparam int COLUMNS_PER_LANE = COLUMNS / LANES;
  localparam int PADDED_LANE_WIDTH = COLUMNS_PER_LANE * MACRO_WIDTH;
  localparam int PADDED_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam int ROWS = rows_of(SHAPE.depth, FOLD);
  localparam int ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int FOLD_WIDTH = (FOLD > 1) ? $clog2(FOLD) : 1;
  localparam int ROW_ADDRESS_WIDTH = MACRO_ADDRESS_WIDTH + ((FOLD > 1) ? FOLD_WIDTH : 0);
  localparam int EXTENDED_WIDTH = ROW_ADDRESS_WIDTH + ROW_WIDTH;

  if (WIDTH % MASK_WIDTH != 0) begin : g_bad_mask
    $error("hd_ram_array: WIDTH must be a multiple of MASK_WIDTH");
  end

  logic [       PADDED_WIDTH-1:0] padded_write_data;

  // The pad bits of the read data are never used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [       PADDED_WIDTH-1:0] selected_read;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [     EXTENDED_WIDTH-1:0] write_extended;
  logic [     EXTENDED_WIDTH-1:0] read_extended;
  logic [          ROW_WIDTH-1:0] write_row;
  logic [          ROW_WIDTH-1:0] read_row;
  logic [MACRO_ADDRESS_WIDTH-1:0] write_word;
  logic [MACRO_ADDRESS_WIDTH-1:0] read_word;
  logic [               FOLD-1:0] slot_write;

  // Row, macro word and slot of each port
  assign write_extended = EXTENDED_WIDTH'(write_address);
  assign read_extended  = EXTENDED_WIDTH'(read_address);
  assign write_row      = write_extended[EXTENDED_WIDTH-1-:ROW_WIDTH];
  assign read_row       = read_extended[EXTENDED_WIDTH-1-:ROW_WIDTH];
  assign write_word     = write_extended[ROW_ADDRESS_WIDTH-1-:MACRO_ADDRESS_WIDTH];
  assign read_word      = read_extended[ROW_ADDRESS_WIDTH-1-:MACRO_ADDRESS_WIDTH];

  if (FOLD > 1) begin : g_folded
    logic [FOLD_WIDTH-1:0] read_slot_q;

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_slot_q <= read_extended[FOLD_WIDTH-1:0];
      end
    end

    // Every slot carries the write data, and the mask picks one
    for (genvar slot = 0; slot < FOLD; slot++) begin : g_slot
      assign slot_write[slot] = write_extended[FOLD_WIDTH-1:0] == FOLD_WIDTH'(slot);
      assign padded_write_data[slot*WIDTH+:WIDTH] = write_data;
    end

    if (PADDED_WIDTH > FOLD * WIDTH) begin : g_pad
      assign padded_write_data[PADDED_WIDTH-1:FOLD*WIDTH] = '0;
    end

    assign read_data = selected_read[read_slot_q*WIDTH+:WIDTH];
  end else begin : g_unfolded
    assign slot_write = 1'b1;

    // Lanes padded to whole columns
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      localparam int PADDED = lane * PADDED_LANE_WIDTH;
      localparam int LOGICAL = lane * LANE_WIDTH;

      assign padded_write_data[PADDED+:LANE_WIDTH] = write_data[LOGICAL+:LANE_WIDTH];
      assign read_data[LOGICAL+:LANE_WIDTH] = selected_read[PADDED+:LANE_WIDTH];

      if (PADDED_LANE_WIDTH > LANE_WIDTH) begin : g_pad
        assign padded_write_data[PADDED+LANE_WIDTH+:PADDED_LANE_WIDTH-LANE_WIDTH] = '0;
      end
    end
  end

  // Bit mask from the slot and the lane mask, shared by every row
  if (SHAPE.regfile) begin : g_write_mask
    logic [PADDED_WIDTH-1:0] padded_mask;

    for (genvar slot = 0; slot < FOLD; slot++) begin : g_slot
      for (genvar lane = 0; lane < MASK_WIDTH; lane++) begin : g_lane
        assign padded_mask[slot*WIDTH+lane*MASK_LANE_WIDTH+:MASK_LANE_WIDTH] =
            {MASK_LANE_WIDTH{slot_write[slot] && write_mask[lane]}};
      end
    end

    if (PADDED_WIDTH > FOLD * WIDTH) begin : g_pad
      assign padded_mask[PADDED_WIDTH-1:FOLD*WIDTH] = '0;
    end
  end

`ifdef VERILATOR
  // ---------------------------------------------------------------------------
  // Row model
  // ---------------------------------------------------------------------------
  // The cycle-based simulator runs the statements of every tile at each edge,
  // and the large tables hold thousands of tiles. It runs this model of the
  // rows in their place. The model keeps the macro words of each row and the
  // read data that the row's macros hold, and it reads, writes and holds as
  // the tiles do, including a one-port row that is written and read at the
  // same edge, whose columns all take the write and hold their read data.
  // The model is no hardware, so it gets no coverage counters.
  /* verilator coverage_off */

  localparam logic [(1<<ROW_WIDTH)-1:0] ROW_PRESENT =
      {(1 << ROW_WIDTH) {1'b1}} >> ((1 << ROW_WIDTH) - ROWS);

  logic [PADDED_WIDTH-1:0] row_memory    [ROWS] [MACRO_DEPTH];
  logic [PADDED_WIDTH-1:0] row_held      [ROWS];
  logic [PADDED_WIDTH-1:0] row_write_mask;
  logic                    row_write;
  logic                    row_read;
  logic                    row_shared;

  assign row_write  = write_enable && ROW_PRESENT[write_row];
  assign row_read   = read_enable && ROW_PRESENT[read_row];
  assign row_shared = row_write && row_read && (write_row == read_row);

  if (SHAPE.regfile) begin : g_regfile_mask
    assign row_write_mask = g_write_mask.padded_mask;
  end else begin : g_one_port_mask
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign row_write_mask[lane*PADDED_LANE_WIDTH+:PADDED_LANE_WIDTH] =
          {PADDED_LANE_WIDTH{row_shared || (slot_write[0] && write_mask[lane])}};
    end
  end

  // Only this process reads the words, so it can take a blocking write, as
  // the macro models do. Register file rows read before they write.
  always_ff @(posedge clk) begin
    if (row_read && (SHAPE.regfile || !row_shared)) begin
      row_held[read_row] <= row_memory[read_row][read_word];
    end
    if (row_write) begin
      /* verilator lint_off BLKSEQ */
      row_memory[write_row][write_word] = (row_memory[write_row][write_word] & ~row_write_mask)
          | (padded_write_data & row_write_mask);
      /* verilator lint_on BLKSEQ */
    end
  end

  // Rows past the last read as zero
  if (ROWS > 1) begin : g_row_select
    logic [ROW_WIDTH-1:0] read_row_q;

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_row_q <= read_row;
      end
    end

    assign selected_read = ROW_PRESENT[read_row_q] ? row_held[read_row_q] : '0;
  end else begin : g_one_row
    assign selected_read = row_held[0];
  end
  /* verilator coverage_on */
`else
  logic [PADDED_WIDTH-1:0] row_read_data[ROWS];

  // Rows past the last read as zero, so the mux has a power-of-two size
  if (ROWS > 1) begin : g_row_select
    logic [PADDED_WIDTH-1:0] row_choice[1<<ROW_WIDTH];
    logic [   ROW_WIDTH-1:0] read_row_q;

    for (genvar row = 0; row < (1 << ROW_WIDTH); row++) begin : g_choice
      if (row < ROWS) begin : g_row
        assign row_choice[row] = row_read_data[row];
      end else begin : g_none
        assign row_choice[row] = '0;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_row_q <= read_row;
      end
    end

    assign selected_read = row_choice[read_row_q];
  end else begin : g_one_row
    assign selected_read = row_read_data[0];
  end

  // ---------------------------------------------------------------------------
  // Macros
  // ---------------------------------------------------------------------------

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic write_hit;
    logic read_hit;

    assign write_hit = write_enable && (write_row == ROW_WIDTH'(row));
    assign read_hit  = read_enable && (read_row == ROW_WIDTH'(row));

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      localparam int BASE = column * MACRO_WIDTH;

      logic [MACRO_WIDTH-1:0] column_data;
      logic [MACRO_WIDTH-1:0] column_read;

      assign column_data = padded_write_data[BASE+:MACRO_WIDTH];
      assign row_read_data[row][BASE+:MACRO_WIDTH] = column_read;

      if (SHAPE.regfile) begin : g_regfile
        logic [MACRO_WIDTH-1:0] column_mask;

        assign column_mask = g_write_mask.padded_mask[BASE+:MACRO_WIDTH];

        case (KIND)
          REGFILE_32X46: begin : g_regfile_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .wen_in   (write_hit),
                .waddr_in (write_word),
                .wdata_in (column_data),
                .wmask_in (column_mask),
                .rclk     (clk),
                .ren_in   (read_hit),
                .raddr_in (read_word),
                .rdata_out(column_read)
            );
          end
          REGFILE_64X64: begin : g_regfile_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .wen_in   (write_hit),
                .waddr_in (write_word),
                .wdata_in (column_data),
                .wmask_in (column_mask),
                .rclk     (clk),
                .ren_in   (read_hit),
                .raddr_in (read_word),
                .rdata_out(column_read)
            );
          end
          default:
          begin : g_regfile_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .wen_in   (write_hit),
                .waddr_in (write_word),
                .wdata_in (column_data),
                .wmask_in (column_mask),
                .rclk     (clk),
                .ren_in   (read_hit),
                .raddr_in (read_word),
                .rdata_out(column_read)
            );
          end
        endcase
      end else begin : g_one_port
        localparam int LANE = column / COLUMNS_PER_LANE;

        logic                           chip_enable;
        logic [MACRO_ADDRESS_WIDTH-1:0] macro_word;

        // A write enables only the columns of its own lane
        assign chip_enable = (write_hit && slot_write[0] && write_mask[LANE]) || read_hit;
        assign macro_word  = write_hit ? write_word : read_word;

        case (KIND)
          RAM7_64X21: begin : g_ram7_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (write_hit),
                .addr_in(macro_word),
                .wd_in  (column_data),
                .rd_out (column_read)
            );
          end
          RAM_64X20: begin : g_ram_64x20
            fakeram_64x20 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (write_hit),
                .addr_in(macro_word),
                .wd_in  (column_data),
                .rd_out (column_read)
            );
          end
          RAM_64X22: begin : g_ram_64x22
            fakeram_64x22 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (write_hit),
                .addr_in(macro_word),
                .wd_in  (column_data),
                .rd_out (column_read)
            );
          end
          RAM7_64X25: begin : g_ram7_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (write_hit),
                .addr_in(macro_word),
                .wd_in  (column_data),
                .rd_out (column_read)
            );
          end
          RAM7_64X28: begin : g_ram7_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (write_hit),
                .addr_in(macro_word),
                .wd_in  (column_data),
                .rd_out (column_read)
            );
          end
          RAM7_64X256: begin : g_ram7_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (write_hit),
                .addr_in(macro_word),
                .wd_in  (column_data),
                .rd_out (column_read)
            );
          end
          RAM_32X46: begin : g_ram_32x46
            fakeram_32x46 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (write_hit),
                .addr_in(macro_word),
                .wd_in  (column_data),
                .rd_out (column_read)
            );
          end
          RAM7_128X64: begin : g_ram7_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (write_hit),
                .addr_in(macro_word),
                .wd_in  (column_data),
                .rd_out (column_read)
            );
          end
          RAM7_256X32: begin : g_ram7_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (write_hit),
                .addr_in(macro_word),
                .wd_in  (column_data),
                .rd_out (column_read)
            );
          end
          RAM7_256X34: begin : g_ram7_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (write_hit),
                .addr_in(macro_word),
                .wd_in  (column_data),
                .rd_out (column_read)
            );
          end
          RAM_256X64: begin : g_ram_256x64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (write_hit),
                .addr_in(macro_word),
                .wd_in  (column_data),
                .rd_out (column_read)
            );
          end
          RAM_256X128: begin : g_ram_256x128
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (write_hit),
                .addr_in(macro_word),
                .wd_in  (column_data),
                .rd_out (column_read)
            );
          end
          RAM7_256X256: begin : g_ram7_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (write_hit),
                .addr_in(macro_word),
                .wd_in  (column_data),
                .rd_out (column_read)
            );
          end
          RAM_512X8: begin : g_ram_512x8
            fakeram_512x8 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (write_hit),
                .addr_in(macro_word),
                .wd_in  (column_data),
                .rd_out (column_read)
            );
          end
          default:
          begin : g_ram7_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (chip_enable),
                .we_in  (write_hit),
                .addr_in(macro_word),
                .wd_in  (column_data),
                .rd_out (column_read)
            );
          end
        endcase
      end
    end
  end
`endif

endmodule
