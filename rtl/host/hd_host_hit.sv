// =============================================================================
// hd_host_hit.sv: hit block merge, one whole block at a time
// =============================================================================

module hd_host_hit
  import hd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Engine hit streams
    input  logic [ENGINES-1:0]                  in_valid,
    output logic [ENGINES-1:0]                  in_ready,
    input  logic [ENGINES-1:0][HOST_DATA_W-1:0] in_data,
    input  logic [ENGINES-1:0]                  in_last,

    // Merged stream; first marks a block's header word 0
    output logic                   out_valid,
    input  logic                   out_ready,
    output logic [HOST_DATA_W-1:0] out_data,
    output logic                   out_last,
    output logic                   out_first
);

  localparam int ARB_W = $clog2(ENGINES);
  localparam int BEAT_W_ALL = HOST_DATA_W + 2;

  // ---------------------------------------------------------------------------
  // Owner of the block in progress
  // ---------------------------------------------------------------------------

  // The engine of the next block is picked and registered while the current
  // block runs, so the data select comes from a register and the arbitration
  // over every engine stays out of the data path. A block of two beats or
  // more follows the one before it with no idle cycle.
  logic [ENGINES-1:0] grant;
  logic               grant_valid;
  logic [ENGINES-1:0] request;
  logic               active;
  logic               started;
  logic [ENGINES-1:0] owner;
  logic               next_valid;
  logic [ENGINES-1:0] next_owner;
  logic               pick;
  logic               switch_owner;
  logic               slice_ready;
  logic               beat_fire;
  logic               beat_last;

  // The one-hot grant is registered whole
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  ARB_W-1:0] grant_index;
  /* verilator lint_on UNUSEDSIGNAL */

  assign request = in_valid & ~(active ? owner : '0);

  hd_arb_rr #(
      .N(ENGINES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (pick),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  assign pick = !next_valid && grant_valid;
  assign beat_fire = active && slice_ready && ((in_valid & owner) != '0);
  assign switch_owner = next_valid && (!active || (beat_fire && beat_last));
  assign in_ready = (rst_n && slice_ready && active) ? owner : '0;

  always_comb begin
    beat_last = 1'b0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (owner[engine]) begin
        beat_last = beat_last | in_last[engine];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active     <= 1'b0;
      started    <= 1'b0;
      next_valid <= 1'b0;
    end else begin
      if (switch_owner) begin
        active  <= 1'b1;
        started <= 1'b0;
      end else if (beat_fire) begin
        active  <= !beat_last;
        started <= !beat_last;
      end
      if (switch_owner) begin
        next_valid <= 1'b0;
      end else if (pick) begin
        next_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (switch_owner) begin
      owner <= next_owner;
    end
    if (pick) begin
      next_owner <= grant;
    end
  end

  // ---------------------------------------------------------------------------
  // Output slice
  // ---------------------------------------------------------------------------

  logic [HOST_DATA_W-1:0] beat_data;
  logic [ BEAT_W_ALL-1:0] slice_out;

  always_comb begin
    beat_data = '0;
    for (int engine = 0; engine < ENGINES; engine++) begin
      if (owner[engine]) begin
        beat_data = beat_data | in_data[engine];
      end
    end
  end

  hd_reg_slice #(
      .WIDTH(BEAT_W_ALL)
  ) u_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_fire),
      .in_ready (slice_ready),
      .in_data  ({!started, beat_last, beat_data}),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (slice_out)
  );

  assign {out_first, out_last, out_data} = slice_out;

endmodule
