// =============================================================================
// hd_age_reach.sv: ticks from the current fire time to a deadline
// =============================================================================

// Computes n = ceil(delta / tick_ns), bounded to 1 to WHEEL_TICKS - 1, as a
// restoring division against the shifted tick period, one quotient bit per
// stage. The payload travels beside the quotient.
module hd_age_reach #(
    parameter int PAYLOAD_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic        [         31:0] tick_ns,
    input logic                        in_valid,
    input logic signed [         63:0] in_delta,
    input logic        [PAYLOAD_W-1:0] in_payload,

    output logic                      out_valid,
    output logic [hd_pkg::TICK_W-1:0] out_ticks,
    output logic [     PAYLOAD_W-1:0] out_payload
);
  import hd_pkg::*;

  localparam int STAGES = TICK_W;
  localparam int REST_W = 32 + TICK_W + 1;
  localparam logic [TICK_W-1:0] TICKS_MAX = TICK_W'(WHEEL_TICKS - 1);

  // ---------------------------------------------------------------------------
  // Bounds
  // ---------------------------------------------------------------------------

  logic signed [64:0] tick_wide;
  logic signed [64:0] span_wide;
  logic               near;
  logic               far;

  // The period is registered to keep the configuration port off the quotient
  // stages. A TICK_NS change takes effect at the next advance, so a visit
  // divided by the old period for one more cycle is placed as by the old one.
  logic        [31:0] period;

  always_ff @(posedge clk) begin
    period <= tick_ns;
  end

  assign tick_wide = 65'(period);
  assign span_wide = 65'(period) <<< TICK_W;
  assign near      = 65'(in_delta) <= tick_wide;
  assign far       = 65'(in_delta) > span_wide;

  logic                 head_valid;
  logic                 head_fixed;
  logic [   TICK_W-1:0] head_ticks;
  logic [   REST_W-1:0] head_rest;
  logic [PAYLOAD_W-1:0] head_payload;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else begin
      head_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    head_payload <= in_payload;
    head_fixed   <= near || far;
    head_ticks   <= near ? TICK_W'(1) : TICKS_MAX;
    head_rest    <= REST_W'(in_delta - 64'sd1);
  end

  // ---------------------------------------------------------------------------
  // Quotient stages
  // ---------------------------------------------------------------------------

  logic [STAGES:0]                valid;
  logic [STAGES:0]                fixed;
  logic [STAGES:0][   TICK_W-1:0] quotient;
  // The last remainder is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STAGES:0][   REST_W-1:0] rest;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [STAGES:0][PAYLOAD_W-1:0] payload;
  // The last copy is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STAGES:0][         31:0] stage_period;
  /* verilator lint_on UNUSEDSIGNAL */

  // Each stage holds its own copy of the period, which travels one stage per
  // cycle beside the visit. This splits the fan-out of the period register,
  // and every stage of a visit divides by the same period.
  always_ff @(posedge clk) begin
    stage_period[0] <= period;
  end

  assign valid[0]    = head_valid;
  assign fixed[0]    = head_fixed;
  assign quotient[0] = head_fixed ? head_ticks : '0;
  assign rest[0]     = head_rest;
  assign payload[0]  = head_payload;

  // Ahead of the stage of quotient bit b the remainder is below the period
  // shifted by b + 1, so it has no set bit above b + 32. The stage subtracts
  // the period from bits b to b + 32 alone, and keeps only the 32 + b bits
  // that its result can hold. The upper half of the subtract is formed for
  // both borrows of the lower half, which picks one, so no borrow ripples
  // through all 33 bits.
  localparam int SPLIT = 16;
  localparam int UPPER_W = 33 - SPLIT;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int BIT = STAGES - 1 - stage;
    localparam int KEPT_W = 32 + BIT;

    logic [    SPLIT:0] lower;
    logic [UPPER_W-1:0] upper_plain;
    logic [UPPER_W-1:0] upper_borrowed;
    logic [       32:0] difference;
    logic               taken;
    logic [ KEPT_W-1:0] reduced;

    assign lower = {1'b0, rest[stage][BIT+:SPLIT]} - {1'b0, stage_period[stage][SPLIT-1:0]};
    assign upper_plain = rest[stage][BIT+SPLIT+:UPPER_W] - UPPER_W'(stage_period[stage][31:SPLIT]);
    assign upper_borrowed = rest[stage][BIT+SPLIT+:UPPER_W] +
        ~UPPER_W'(stage_period[stage][31:SPLIT]);
    assign difference = {lower[SPLIT] ? upper_borrowed : upper_plain, lower[SPLIT-1:0]};
    assign taken = !fixed[stage] && !difference[32];

    if (BIT == 0) begin : g_last
      assign reduced = difference[31:0];
    end else begin : g_upper
      assign reduced = {difference[31:0], rest[stage][BIT-1:0]};
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid[stage+1] <= 1'b0;
      end else begin
        valid[stage+1] <= valid[stage];
      end
    end

    always_ff @(posedge clk) begin
      stage_period[stage+1] <= stage_period[stage];
      fixed[stage+1] <= fixed[stage];
      payload[stage+1] <= payload[stage];
      if (taken) begin
        rest[stage+1]     <= REST_W'(reduced);
        quotient[stage+1] <= quotient[stage] | (TICK_W'(1) << BIT);
      end else begin
        rest[stage+1]     <= REST_W'(rest[stage][KEPT_W-1:0]);
        quotient[stage+1] <= quotient[stage];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid[STAGES];
    end
  end

  always_ff @(posedge clk) begin
    out_payload <= payload[STAGES];
    if (fixed[STAGES]) begin
      out_ticks <= quotient[STAGES];
    end else if (quotient[STAGES] == TICKS_MAX) begin
      out_ticks <= TICKS_MAX;
    end else begin
      out_ticks <= quotient[STAGES] + TICK_W'(1);
    end
  end

endmodule
