// =============================================================================
// hd_cmgr_cam.sv: directory key store and full-key search
// =============================================================================

// The search takes two cycles. The first compares every cell key with the
// search key in SLICES registered slices, the second ANDs the slices into the
// match vector, which holds until the next search.
module hd_cmgr_cam
  import hd_pkg::*;
#(
    parameter int SLICES      = 4,
    parameter int ENTRY_COUNT = DIR_ENTRIES
) (
    input  logic                      clk,
    // Key write at allocation
    input  logic                      write_valid,
    input  logic    [ENTRY_COUNT-1:0] write_cell,
    input  hd_key_t                   write_key,
    // Search
    input  logic                      search_compare,
    input  logic                      search_combine,
    input  hd_key_t                   search_key,
    input  logic    [ENTRY_COUNT-1:0] occupied,
    output logic    [ENTRY_COUNT-1:0] match
);

  localparam int SLICE_W = KEY_W / SLICES;

  if (SLICE_W * SLICES != KEY_W) begin : g_slice_check
    $error("SLICES must divide the key width");
  end

  logic [      KEY_W-1:0] cell_key            [ENTRY_COUNT];
  logic [     SLICES-1:0] slice_equal         [ENTRY_COUNT];
  logic [      KEY_W-1:0] search_bits;
  logic [ENTRY_COUNT-1:0] occupied_at_compare;

  assign search_bits = search_key;

  // -----------------------------------------------------------------------------
  // Key store
  // -----------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
      if (write_valid && write_cell[entry]) begin
        cell_key[entry] <= write_key;
      end
    end
  end

  // -----------------------------------------------------------------------------
  // Slice compare
  // -----------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (search_compare) begin
      for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
        for (int slice = 0; slice < SLICES; slice++) begin
          slice_equal[entry][slice] <= cell_key[entry][slice*SLICE_W+:SLICE_W]
              == search_bits[slice*SLICE_W+:SLICE_W];
        end
      end
      occupied_at_compare <= occupied;
    end
  end

  // -----------------------------------------------------------------------------
  // Match vector
  // -----------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (search_combine) begin
      for (int entry = 0; entry < ENTRY_COUNT; entry++) begin
        match[entry] <= (&slice_equal[entry]) && occupied_at_compare[entry];
      end
    end
  end

endmodule
