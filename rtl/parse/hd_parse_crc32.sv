// =============================================================================
// hd_parse_crc32.sv: two-stage CRC-32 of the canonical key
// =============================================================================

// zlib's CRC-32 (reflected 0xEDB88320, initial and final inversion) over the
// 41 key bytes, byte 0 first. The CRC is affine in the key, so each result
// bit is the parity of a constant subset of key bits and a constant. The
// subsets are built at elaboration. The first stage takes the parity of each
// half of the key, the second combines the halves.
module hd_parse_crc32
  import hd_pkg::*;
(
    input  logic                    clk,
    input  hd_key_t                 key,
    output logic    [FLOW_ID_W-1:0] crc
);

  localparam logic [31:0] POLYNOMIAL = 32'hEDB8_8320;
  localparam int HALF = KEY_W / 2;

  typedef logic [FLOW_ID_W-1:0][KEY_W-1:0] crc_masks_t;

  // One zero bit through the reflected shift register
  function automatic logic [31:0] shift_zero(logic [31:0] state);
    return (state >> 1) ^ (state[0] ? POLYNOMIAL : 32'h0);
  endfunction

  // Key bit k is bit k % 8 of byte 40 - k / 8 and enters at step
  // 8 * byte + bit; its column is the polynomial shifted through the steps
  // that follow it
  function automatic crc_masks_t crc_masks();
    crc_masks_t masks;
    logic [31:0] column = POLYNOMIAL;
    for (int step = KEY_W - 1; step >= 0; step--) begin
      logic [$clog2(KEY_W)-1:0] key_bit;
      key_bit = $clog2(KEY_W)'(8 * (KEY_BYTES - 1 - step / 8) + step % 8);
      for (int index = 0; index < FLOW_ID_W; index++) begin
        masks[index][key_bit] = column[index];
      end
      column = shift_zero(column);
    end
    return masks;
  endfunction

  function automatic logic [31:0] crc_of_zero_key();
    logic [31:0] state = 32'hFFFF_FFFF;
    for (int step = 0; step < KEY_W; step++) begin
      state = shift_zero(state);
    end
    return ~state;
  endfunction

  localparam crc_masks_t MASKS = crc_masks();
  localparam logic [31:0] OFFSET = crc_of_zero_key();

  logic [FLOW_ID_W-1:0] parity_high;
  logic [FLOW_ID_W-1:0] parity_low;

  // Half parities
  always_ff @(posedge clk) begin
    for (int index = 0; index < FLOW_ID_W; index++) begin
      parity_high[index] <= ^(key[KEY_W-1:HALF] & MASKS[index][KEY_W-1:HALF]);
      parity_low[index]  <= ^(key[HALF-1:0] & MASKS[index][HALF-1:0]);
    end
  end

  // Result
  always_ff @(posedge clk) begin
    crc <= parity_high ^ parity_low ^ OFFSET;
  end

endmodule
