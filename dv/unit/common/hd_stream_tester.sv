// =============================================================================
// hd_stream_tester.sv: stimulus and queue scoreboard for stream buffers
// =============================================================================

// Drives one buffer through random, fill, drain, full-rate and bursty phases
// and compares it with a queue model. CAPACITY is the number of entries the
// buffer holds. With VALID_LAG of zero, out_valid must equal "model not
// empty"; otherwise an entry must be offered within VALID_LAG cycles.
module hd_stream_tester #(
    parameter  int    WIDTH       = 8,
    parameter  int    CAPACITY    = 4,
    parameter  bit    HAS_COUNT   = 1'b1,
    parameter  int    VALID_LAG   = 0,
    parameter  string NAME        = "buffer",
    localparam int    COUNT_WIDTH = $clog2(CAPACITY + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    output logic                   in_valid,
    input  logic                   in_ready,
    output logic [      WIDTH-1:0] in_data,
    input  logic                   out_valid,
    output logic                   out_ready,
    input  logic [      WIDTH-1:0] out_data,
    input  logic [COUNT_WIDTH-1:0] count,
    output logic                   done,
    output int                     errors,
    output int                     transfers
);

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  typedef enum int {
    PHASE_RANDOM,
    PHASE_FILL,
    PHASE_DRAIN,
    PHASE_FULL_RATE,
    PHASE_BURSTS,
    PHASE_FINAL_DRAIN,
    PHASE_DONE
  } phase_e;

  localparam int RANDOM_CYCLES = 3000;
  localparam int FILL_CYCLES = 3 * CAPACITY + 20;
  localparam int FULL_RATE_CYCLES = 400;
  localparam int FULL_RATE_WARMUP = 8;
  localparam int BURST_CYCLES = 4000;

  phase_e             phase;
  int                 phase_cycle;
  logic   [WIDTH-1:0] model       [$];
  int                 valid_wait;
  int                 in_percent;
  int                 out_percent;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    logic [31:0] chunk;
    for (int position = 0; position < WIDTH; position++) begin
      if (position % 32 == 0) begin
        chunk = $urandom();
      end
      word[position] = chunk[position%32];
    end
    return word;
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 10) begin
      $display("ERROR %s phase %0d cycle %0d: %s", NAME, phase, phase_cycle, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks, model and stimulus
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      phase       <= PHASE_RANDOM;
      phase_cycle <= 0;
      in_valid    <= 1'b0;
      in_data     <= random_word();
      out_ready   <= 1'b0;
      done        <= 1'b0;
      errors = 0;
      transfers  <= 0;
      valid_wait <= 0;
      model.delete();
    end else begin
      logic push;
      logic pop;
      push = in_valid && in_ready;
      pop  = out_valid && out_ready;

      if ($isunknown({in_ready, out_valid})) begin
        fail("unknown in_ready or out_valid");
      end
      if (in_ready !== (model.size() < CAPACITY)) begin
        fail($sformatf("in_ready %b with %0d entries", in_ready, model.size()));
      end
      if (HAS_COUNT && count !== COUNT_WIDTH'(model.size())) begin
        fail($sformatf("count %0d, model %0d", count, model.size()));
      end
      if (VALID_LAG == 0 && out_valid !== (model.size() != 0)) begin
        fail($sformatf("out_valid %b with %0d entries", out_valid, model.size()));
      end
      if (VALID_LAG != 0 && out_valid && model.size() == 0) begin
        fail("out_valid while empty");
      end
      valid_wait <= (model.size() != 0 && !out_valid) ? valid_wait + 1 : 0;
      if (VALID_LAG != 0 && valid_wait >= VALID_LAG) begin
        fail($sformatf("entry waiting %0d cycles without out_valid", valid_wait));
      end
      if (phase == PHASE_FULL_RATE && phase_cycle >= FULL_RATE_WARMUP && !(push && pop)) begin
        fail($sformatf("bubble at full rate (push %b pop %b)", push, pop));
      end

      if (pop) begin
        if (model.size() == 0) begin
          fail("pop from an empty model");
        end else begin
          if (out_data !== model[0]) begin
            fail($sformatf("out_data %h, expected %h", out_data, model[0]));
          end
          void'(model.pop_front());
          transfers <= transfers + 1;
        end
      end
      if (push) begin
        model.push_back(in_data);
      end

      // Phase sequence
      phase_cycle <= phase_cycle + 1;
      case (phase)
        PHASE_RANDOM:
        if (phase_cycle == RANDOM_CYCLES) begin
          phase <= PHASE_FILL;
          phase_cycle <= 0;
        end
        PHASE_FILL:
        if (phase_cycle == FILL_CYCLES) begin
          phase <= PHASE_DRAIN;
          phase_cycle <= 0;
        end
        PHASE_DRAIN:
        if (phase_cycle == FILL_CYCLES) begin
          phase <= PHASE_FULL_RATE;
          phase_cycle <= 0;
        end
        PHASE_FULL_RATE:
        if (phase_cycle == FULL_RATE_CYCLES) begin
          phase <= PHASE_BURSTS;
          phase_cycle <= 0;
        end
        PHASE_BURSTS:
        if (phase_cycle == BURST_CYCLES) begin
          phase <= PHASE_FINAL_DRAIN;
          phase_cycle <= 0;
        end
        PHASE_FINAL_DRAIN:
        if (model.size() == 0 && !push && phase_cycle > 10) begin
          phase <= PHASE_DONE;
          done  <= 1'b1;
        end
        default: ;
      endcase

      // Rates of each phase; bursts switch every 64 cycles
      case (phase)
        PHASE_RANDOM: begin
          in_percent  = 50;
          out_percent = 50;
        end
        PHASE_FILL: begin
          in_percent  = 100;
          out_percent = 0;
        end
        PHASE_DRAIN: begin
          in_percent  = 0;
          out_percent = 100;
        end
        PHASE_FULL_RATE: begin
          in_percent  = 100;
          out_percent = 100;
        end
        PHASE_BURSTS: begin
          in_percent  = phase_cycle[6] ? 90 : 25;
          out_percent = phase_cycle[6] ? 30 : 95;
        end
        default: begin
          in_percent  = 0;
          out_percent = 100;
        end
      endcase

      // A beat that was not taken is held
      if (!in_valid || in_ready) begin
        in_valid <= chance(in_percent);
        in_data  <= random_word();
      end
      out_ready <= chance(out_percent);
    end
  end

endmodule
