// =============================================================================
// hd_ftab_fp.sv: on-chip slot fingerprints in four read units
// =============================================================================

// A row holds the fingerprints of eight buckets, and even and odd buckets sit
// in separate banks. Each bank keeps its even and odd rows in separate halves,
// so the four halves read in parallel. A read of two buckets in different
// rows of one half takes two cycles, and read_ready is low in the second. A
// read in the cycle of a write to the same row returns the old fingerprints.
//
// FP_BUCKET_BITS below BUCKET_BITS keeps the rows of the low buckets only,
// for a layout at reduced size. A table of more buckets then shares rows, so
// the unit clamps its size to the store.
module hd_ftab_fp #(
    parameter  int ID_W           = 8,
    parameter  int FP_BUCKET_BITS = hd_pkg::BUCKET_BITS,
    localparam int BUCKET_W       = hd_pkg::BUCKET_BITS,
    localparam int ROW_W          = BUCKET_W - 4,
    localparam int SLOT_USED_W    = BUCKET_W + 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    read_valid,
    output logic                    read_ready,
    input  logic [    BUCKET_W-1:0] read_bucket_a,
    input  logic [    BUCKET_W-1:0] read_bucket_b,
    input  logic [        ID_W-1:0] read_id,
    output logic                    result_valid,
    output logic [             7:0] result_fp_a,
    output logic [             7:0] result_fp_b,
    output logic [        ID_W-1:0] result_id,
    input  logic                    write_valid,
    input  logic [ SLOT_USED_W-1:0] write_slot,
    input  logic [hd_pkg::FP_W-1:0] write_fp,
    input  logic                    clear_valid,
    input  logic [       ROW_W-1:0] clear_row
);
  import hd_pkg::*;

  localparam int BANKS = 2;
  localparam int HALVES = 2;
  localparam int UNITS = BANKS * HALVES;
  localparam int ROW_BUCKETS = 8;
  localparam int ROW_SLOTS = 2 * ROW_BUCKETS;
  localparam int ROW_BITS = ROW_SLOTS * FP_W;
  localparam int STORE_ROW_W = FP_BUCKET_BITS - 4;
  localparam int HALF_ROWS = 1 << (STORE_ROW_W - 1);

  if (FP_BUCKET_BITS > BUCKET_W || FP_BUCKET_BITS < hd_pkg::TABLE_BUCKET_BITS_MIN) begin : g_bad_size
    $error("hd_ftab_fp: FP_BUCKET_BITS outside the table sizes");
  end

  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [2:0]       lane;
    logic             bank;
  } bucket_place_t;

  function automatic bucket_place_t place_of(logic [BUCKET_W-1:0] bucket);
    bucket_place_t place;
    place.row  = bucket[BUCKET_W-1:4];
    place.lane = bucket[3:1];
    place.bank = bucket[0];
    return place;
  endfunction

  // Read unit of a place: its bank and the parity of its row
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] unit_of(bucket_place_t place);
    return {place.bank, place.row[0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Read scheduling
  // ---------------------------------------------------------------------------

  bucket_place_t                place_a;
  bucket_place_t                place_b;
  logic                         accept;
  logic                         conflict;

  // The second read needs only the row and bank of its bucket
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         second_pending;
  bucket_place_t                pending_place;

  logic                         unit_read      [UNITS];
  logic          [   ROW_W-2:0] unit_row       [UNITS];
  logic          [ROW_BITS-1:0] unit_data      [UNITS];

  logic                         result_next;
  logic                         capture_next;
  logic                         use_held;
  bucket_place_t                result_a;
  bucket_place_t                result_b;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [         7:0] held_a;
  logic          [    ID_W-1:0] request_id;

  // Two buckets in one row of one unit share a read
  assign place_a    = place_of(read_bucket_a);
  assign place_b    = place_of(read_bucket_b);
  assign conflict   = (unit_of(place_a) == unit_of(place_b)) && (place_a.row != place_b.row);
  assign read_ready = rst_n && !second_pending;
  assign accept     = read_valid && read_ready;

  always_comb begin
    for (int unit = 0; unit < UNITS; unit++) begin
      unit_read[unit] = 1'b0;
      unit_row[unit]  = '0;
    end
    if (second_pending) begin
      unit_read[unit_of(pending_place)] = 1'b1;
      unit_row[unit_of(pending_place)]  = pending_place.row[ROW_W-1:1];
    end else if (accept) begin
      unit_read[unit_of(place_a)] = 1'b1;
      unit_row[unit_of(place_a)]  = place_a.row[ROW_W-1:1];
      if (!conflict) begin
        unit_read[unit_of(place_b)] = 1'b1;
        unit_row[unit_of(place_b)]  = place_b.row[ROW_W-1:1];
      end
    end
  end

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_pending <= 1'b0;
      result_next    <= 1'b0;
      capture_next   <= 1'b0;
      result_valid   <= 1'b0;
    end else begin
      second_pending <= accept && conflict;
      result_next    <= second_pending || (accept && !conflict);
      capture_next   <= accept && conflict;
      result_valid   <= result_next;
    end
  end

  // Places of the request in flight
  always_ff @(posedge clk) begin
    if (accept) begin
      pending_place <= place_b;
      result_a      <= place_a;
      result_b      <= place_b;
      use_held      <= conflict;
      request_id    <= read_id;
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------

  function automatic logic [7:0] lane_of(logic [ROW_BITS-1:0] data, logic [2:0] lane);
    return data[8*lane+:8];
  endfunction

  logic [7:0] lane_a_now;
  logic [7:0] lane_b_now;

  assign lane_a_now = lane_of(unit_data[unit_of(result_a)], result_a.lane);
  assign lane_b_now = lane_of(unit_data[unit_of(result_b)], result_b.lane);

  always_ff @(posedge clk) begin
    if (capture_next) begin
      held_a <= lane_a_now;
    end
    if (result_next) begin
      result_fp_a <= use_held ? (capture_next ? lane_a_now : held_a) : lane_a_now;
      result_fp_b <= lane_b_now;
      result_id   <= request_id;
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------

  logic [SLOT_USED_W-1:0] slot_index;

  assign slot_index = write_slot;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic                 write_enable;
    logic [    ROW_W-1:0] write_row;
    logic [ ROW_BITS-1:0] write_data;
    logic [ROW_SLOTS-1:0] write_mask;

    always_comb begin
      write_enable = 1'b0;
      write_row    = clear_row;
      write_data   = '0;
      write_mask   = '1;
      if (clear_valid) begin
        write_enable = 1'b1;
      end else if (write_valid && (slot_index[1] == 1'(bank))) begin
        write_enable = 1'b1;
        write_row    = slot_index[SLOT_USED_W-1:5];
        write_data   = {ROW_SLOTS{write_fp}};
        write_mask   = ROW_SLOTS'(1) << {slot_index[4:2], slot_index[0]};
      end
    end

    for (genvar half = 0; half < HALVES; half++) begin : g_half
      localparam int UNIT = HALVES * bank + half;

      hd_ram_array #(
          .WIDTH      (ROW_BITS),
          .DEPTH      (HALF_ROWS),
          .MASK_WIDTH (ROW_SLOTS),
          .SINGLE_PORT(1'b0)
      ) u_half (
          .clk          (clk),
          .write_enable (write_enable && (write_row[0] == 1'(half))),
          .write_address(write_row[STORE_ROW_W-1:1]),
          .write_data   (write_data),
          .write_mask   (write_mask),
          .read_enable  (unit_read[UNIT]),
          .read_address (unit_row[UNIT][STORE_ROW_W-2:0]),
          .read_data    (unit_data[UNIT])
      );
    end
  end

endmodule
