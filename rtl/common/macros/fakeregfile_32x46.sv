// =============================================================================
// fakeregfile_32x46.sv: model of the 32 x 46 register file macro
// =============================================================================

// A set mask bit writes its data bit. A read of the word written at the same
// edge returns the old word, and the port holds its data while not reading.
module fakeregfile_32x46 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        rclk,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out
);

  logic [45:0] memory[32];

  // One process serves both ports on wclk, which the RAM wrappers tie to
  // rclk. It reads before it writes, so a read of the word written at the
  // same edge returns the old word, and the array can take a blocking write.
  // That spares a cycle-based simulator the deferred write of each of the
  // thousands of tiles, and an idle tile costs it one test.
  always_ff @(posedge wclk) begin
    if (ren_in || wen_in) begin
      if (ren_in) begin
        rdata_out <= memory[raddr_in];
      end
      if (wen_in) begin
        /* verilator lint_off BLKSEQ */
        memory[waddr_in] = (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
        /* verilator lint_on BLKSEQ */
      end
    end
  end

endmodule
