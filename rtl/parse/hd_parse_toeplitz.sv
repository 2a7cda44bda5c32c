// =============================================================================
// hd_parse_toeplitz.sv: two-stage Toeplitz hash of the canonical key
// =============================================================================

// RSS Toeplitz hash with the first secret bit in secret[383] and the first
// key bit in key[327]. Result bit t is the parity of the key ANDed with the
// secret window that starts t + 25 bits above the secret's low end. The
// first stage takes the parity of each half of the key.
module hd_parse_toeplitz
  import hd_pkg::*;
(
    input  logic                         clk,
    // A 41-byte key uses the first 359 secret bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [TOEPLITZ_KEY_W-1:0] secret,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hd_key_t                      key,
    output logic    [              31:0] hash
);

  localparam int HALF = KEY_W / 2;
  localparam int WINDOW_BASE = TOEPLITZ_KEY_W - KEY_W - 31;

  logic [KEY_W-1:0] window      [32];
  logic [     31:0] parity_high;
  logic [     31:0] parity_low;

  for (genvar index = 0; index < 32; index++) begin : g_window
    assign window[index] = secret[WINDOW_BASE+index+:KEY_W];
  end

  // Half parities
  always_ff @(posedge clk) begin
    for (int index = 0; index < 32; index++) begin
      parity_high[index] <= ^(key[KEY_W-1:HALF] & window[index][KEY_W-1:HALF]);
      parity_low[index]  <= ^(key[HALF-1:0] & window[index][HALF-1:0]);
    end
  end

  // Result
  always_ff @(posedge clk) begin
    hash <= parity_high ^ parity_low;
  end

endmodule
