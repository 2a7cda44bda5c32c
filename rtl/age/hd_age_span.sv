// =============================================================================
// hd_age_span.sv: wheel ticks of each state's timeout
// =============================================================================

// The ticks of the four timeouts are derived from the configuration by one
// restoring divider, one quotient bit per two cycles, taking the states in
// turn, so a configuration change is applied within 140 cycles. For a
// timeout T and k = floor(T / TICK_NS), an entry whose reference time lies s
// ns after the current tick's fire time is due k + 1 ticks ahead, or k + 2
// when s is above gap = TICK_NS - (T mod TICK_NS). Both counts are bounded by
// the horizon.
module hd_age_span
  import hd_pkg::*;
#(
    localparam int TIMEOUTS = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [TIMEOUTS-1:0][31:0] timeout,
    input logic [        31:0]       tick_ns,
    input logic [  TICK_W-1:0]       horizon,

    output logic [TIMEOUTS-1:0][TICK_W-1:0] near,
    output logic [TIMEOUTS-1:0][TICK_W-1:0] far,
    output logic [TIMEOUTS-1:0][      31:0] gap
);

  localparam int STEPS = TICK_W + 1;
  localparam int STEP_W = $clog2(STEPS + 2);
  localparam int DIVISOR_W = 32 + TICK_W;
  localparam int LOW_W = DIVISOR_W / 2;
  localparam int HIGH_W = DIVISOR_W - LOW_W;

  // ---------------------------------------------------------------------------
  // Divider
  // ---------------------------------------------------------------------------

  logic [          1:0] state;
  logic [   STEP_W-1:0] step;
  logic                 half;
  logic [DIVISOR_W-1:0] rest;
  logic [     TICK_W:0] quotient;
  logic [         31:0] period;
  logic [   TICK_W-1:0] bound;
  logic [DIVISOR_W-1:0] divisor;
  logic [      LOW_W:0] low_difference;
  logic [     HIGH_W:0] high_difference;
  logic [DIVISOR_W-1:0] difference;
  logic                 below;
  logic                 done;

  // Step 0 loads, steps 1 to 13 take quotient bits 12 to 0 against a divisor
  // that shifts down one place per step, and the last step writes the
  // result. Each quotient step takes two cycles: the first subtracts the low
  // half and registers its borrow, and the second subtracts the high half
  // and decides.
  assign high_difference = {1'b0, rest[DIVISOR_W-1:LOW_W]} -
      {1'b0, divisor[DIVISOR_W-1:LOW_W]} - (HIGH_W + 1)'(low_difference[LOW_W]);
  assign difference = {high_difference[HIGH_W-1:0], low_difference[LOW_W-1:0]};
  assign below = high_difference[HIGH_W];
  assign done = step == STEP_W'(STEPS + 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= '0;
      step  <= '0;
      half  <= 1'b0;
    end else if (done) begin
      state <= state + 1'b1;
      step  <= '0;
    end else if (step == '0 || half) begin
      step <= step + 1'b1;
      half <= 1'b0;
    end else begin
      half <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (step == '0) begin
      rest     <= DIVISOR_W'({timeout[state], 10'd0});
      quotient <= '0;
      period   <= tick_ns;
      divisor  <= DIVISOR_W'(tick_ns) << TICK_W;
      bound    <= horizon;
    end else if (!done && !half) begin
      low_difference <= {1'b0, rest[LOW_W-1:0]} - {1'b0, divisor[LOW_W-1:0]};
    end else if (!done) begin
      divisor  <= divisor >> 1;
      quotient <= {quotient[TICK_W-1:0], !below};
      if (!below) begin
        rest <= difference;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------

  // A quotient of 4,095 or more is placed at the horizon
  logic [TICK_W+1:0] count_near;
  logic [TICK_W+1:0] count_far;

  assign count_near = (TICK_W + 2)'(quotient) + (TICK_W + 2)'(1);
  assign count_far  = (TICK_W + 2)'(quotient) + (TICK_W + 2)'(2);

  logic [TIMEOUTS-1:0][TICK_W-1:0] near_count;
  logic [TIMEOUTS-1:0][TICK_W-1:0] far_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      near_count <= {TIMEOUTS{TICK_W'(1)}};
      far_count  <= {TIMEOUTS{TICK_W'(1)}};
      gap        <= '0;
    end else if (done) begin
      near_count[state] <= (count_near > (TICK_W + 2)'(bound)) ? bound : TICK_W'(count_near);
      far_count[state]  <= (count_far > (TICK_W + 2)'(bound)) ? bound : TICK_W'(count_far);
      gap[state]        <= period - 32'(rest);
    end
  end

  // ---------------------------------------------------------------------------
  // Settled results
  // ---------------------------------------------------------------------------

  // A state's counts are given only while its timeout, the period and the
  // horizon equal those they were divided from, and are 1 otherwise, so the
  // entry's visit places it by the deadline. A notice taken just after
  // TICK_NS is first set would else get the counts of a zero period, which
  // are the horizon.
  logic [TIMEOUTS-1:0][      31:0] result_timeout;
  logic [TIMEOUTS-1:0][      31:0] result_period;
  logic [TIMEOUTS-1:0][TICK_W-1:0] result_bound;
  logic [TIMEOUTS-1:0][      31:0] load_timeout;
  logic [TIMEOUTS-1:0]             settled;

  always_ff @(posedge clk) begin
    if (step == '0) begin
      load_timeout[state] <= timeout[state];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_timeout <= '0;
      result_period  <= '0;
      result_bound   <= '0;
    end else if (done) begin
      result_timeout[state] <= load_timeout[state];
      result_period[state]  <= period;
      result_bound[state]   <= bound;
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < TIMEOUTS; index++) begin
      settled[index] <= rst_n && !(done && state == 2'(index)) &&
          result_timeout[index] == timeout[index] && result_period[index] == tick_ns &&
          result_bound[index] == horizon;
    end
  end

  always_comb begin
    for (int index = 0; index < TIMEOUTS; index++) begin
      near[index] = settled[index] ? near_count[index] : TICK_W'(1);
      far[index]  = settled[index] ? far_count[index] : TICK_W'(1);
    end
  end

endmodule
