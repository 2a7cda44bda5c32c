// =============================================================================
// fakeram_64x22.sv: model of the 64 x 22 one-port macro
// =============================================================================

// The port holds its read data while the macro is idle or writing.
module fakeram_64x22 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [21:0] wd_in,
    output logic [21:0] rd_out
);

  logic [21:0] memory[64];

  // Only this process reads the array, so it can take a blocking write.
  // That spares a cycle-based simulator the deferred write of each of the
  // thousands of tiles.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        /* verilator lint_off BLKSEQ */
        memory[addr_in] = wd_in;
        /* verilator lint_on BLKSEQ */
      end else begin
        rd_out <= memory[addr_in];
      end
    end
  end

endmodule
