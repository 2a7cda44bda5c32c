// =============================================================================
// hd_ftab_fp.sv: on-chip slot fingerprints in two banks
// =============================================================================

// A row holds the fingerprints of eight buckets, and even and odd buckets sit
// in separate banks. A read of two buckets in one bank takes two cycles, and
// read_ready is low in the second. A read in the cycle of a write to the same
// row returns the old fingerprints.
module hd_ftab_fp #(
    parameter  int ID_W             = 8,
    localparam int BUCKET_W    = hd_pkg::BUCKET_BITS,
    localparam int ROW_W            = BUCKET_W - 4,
    localparam int SLOT_USED_W      = BUCKET_W + 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        read_valid,
    output logic                        read_ready,
    input  logic [BUCKET_W-1:0] read_bucket_a,
    input  logic [BUCKET_W-1:0] read_bucket_b,
    input  logic [            ID_W-1:0] read_id,
    output logic                        result_valid,
    output logic [                 7:0] result_fp_a,
    output logic [                 7:0] result_fp_b,
    output logic [            ID_W-1:0] result_id,
    input  logic                        write_valid,
    input  logic [     SLOT_USED_W-1:0] write_slot,
    input  logic [    hd_pkg::FP_W-1:0] write_fp,
    input  logic                        clear_valid,
    input  logic [           ROW_W-1:0] clear_row
);
  import hd_pkg::*;

  localparam int BANKS = 2;
  localparam int ROW_BUCKETS = 8;
  localparam int ROW_SLOTS = 2 * ROW_BUCKETS;
  localparam int ROW_BITS = ROW_SLOTS * FP_W;
  localparam int ROWS = 1 << ROW_W;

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

  // ---------------------------------------------------------------------------
  // Read scheduling
  // ---------------------------------------------------------------------------

  bucket_place_t                place_a;
  bucket_place_t                place_b;
  logic                         accept;
  logic                         conflict;
  logic                         same_bucket;

  // The second read needs only the row and bank of its bucket
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         second_pending;
  bucket_place_t                pending_place;

  logic                         bank_read      [BANKS];
  logic          [   ROW_W-1:0] bank_row       [BANKS];
  logic          [ROW_BITS-1:0] bank_data      [BANKS];

  logic                         result_next;
  logic                         capture_next;
  logic                         use_held;
  bucket_place_t                result_a;
  bucket_place_t                result_b;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         result_same;
  logic          [         7:0] held_a;
  logic          [    ID_W-1:0] request_id;

  assign place_a     = place_of(read_bucket_a);
  assign place_b     = place_of(read_bucket_b);
  assign same_bucket = read_bucket_a == read_bucket_b;
  assign conflict    = (place_a.bank == place_b.bank) && !same_bucket;
  assign read_ready  = rst_n && !second_pending;
  assign accept      = read_valid && read_ready;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_read[bank] = 1'b0;
      bank_row[bank]  = '0;
    end
    if (second_pending) begin
      bank_read[pending_place.bank] = 1'b1;
      bank_row[pending_place.bank]  = pending_place.row;
    end else if (accept) begin
      bank_read[place_a.bank] = 1'b1;
      bank_row[place_a.bank]  = place_a.row;
      if (!conflict && !same_bucket) begin
        bank_read[place_b.bank] = 1'b1;
        bank_row[place_b.bank]  = place_b.row;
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
      result_same   <= same_bucket;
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

  assign lane_a_now = lane_of(bank_data[result_a.bank], result_a.lane);
  assign lane_b_now = lane_of(bank_data[result_b.bank], result_b.lane);

  always_ff @(posedge clk) begin
    if (capture_next) begin
      held_a <= lane_a_now;
    end
    if (result_next) begin
      result_fp_a <= use_held ? (capture_next ? lane_a_now : held_a) : lane_a_now;
      result_fp_b <= result_same ? lane_a_now : lane_b_now;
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

    hd_ram_array #(
        .WIDTH      (ROW_BITS),
        .DEPTH      (ROWS),
        .MASK_WIDTH (ROW_SLOTS),
        .SINGLE_PORT(1'b0)
    ) u_bank (
        .clk          (clk),
        .write_enable (write_enable),
        .write_address(write_row),
        .write_data   (write_data),
        .write_mask   (write_mask),
        .read_enable  (bank_read[bank]),
        .read_address (bank_row[bank]),
        .read_data    (bank_data[bank])
    );
  end

endmodule
