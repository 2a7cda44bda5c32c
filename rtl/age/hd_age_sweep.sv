// =============================================================================
// hd_age_sweep.sv: load floor from sweeps of the wheel
// =============================================================================

module hd_age_sweep
  import hd_pkg::*;
#(
    parameter int VISITS = 32,
    parameter int WALKS  = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              clear,
    input logic [LOAD_W-1:0] load_number,
    input logic              fire,
    input logic [ WALKS-1:0] walking,
    input logic [       4:0] entry_count,
    input logic              entry_take,
    input logic [VISITS-1:0] busy,

    output logic [LOAD_W-1:0] load_floor,
    output logic              sweeping
);

  localparam int TURN = WHEEL_TICKS + 1;
  localparam int COUNT_W = $clog2(TURN + 1);

  typedef enum logic [2:0] {
    SWEEP_IDLE,
    SWEEP_DRAIN_START,
    SWEEP_TURN,
    SWEEP_WALKS,
    SWEEP_ENTRIES,
    SWEEP_DRAIN_END
  } sweep_state_e;

  sweep_state_e               state;
  logic         [ LOAD_W-1:0] target;
  logic         [ VISITS-1:0] waiting;
  logic         [  WALKS-1:0] walks_waiting;
  logic         [        4:0] entries_waiting;
  logic         [COUNT_W-1:0] fired;

  // A visit leaves the waiting set once it has been free for a cycle. The
  // lists fired last may still be walked when the turn ends, so their walks
  // and then the entries already queued are waited for before the visits.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state           <= SWEEP_IDLE;
      target          <= load_number;
      load_floor      <= load_number;
      waiting         <= '0;
      walks_waiting   <= '0;
      entries_waiting <= '0;
      fired           <= '0;
    end else if (load_number != target) begin
      state   <= SWEEP_DRAIN_START;
      target  <= load_number;
      waiting <= busy;
    end else begin
      waiting <= waiting & busy;
      case (state)
        SWEEP_DRAIN_START: begin
          if ((waiting & busy) == '0) begin
            state <= SWEEP_TURN;
            fired <= '0;
          end
        end

        SWEEP_TURN: begin
          if (fired == COUNT_W'(TURN)) begin
            state         <= SWEEP_WALKS;
            walks_waiting <= walking;
          end else if (fire) begin
            fired <= fired + 1'b1;
          end
        end

        SWEEP_WALKS: begin
          walks_waiting <= walks_waiting & walking;
          if ((walks_waiting & walking) == '0) begin
            state           <= SWEEP_ENTRIES;
            entries_waiting <= entry_count - 5'(entry_take);
          end
        end

        SWEEP_ENTRIES: begin
          if (entries_waiting == '0) begin
            state   <= SWEEP_DRAIN_END;
            waiting <= busy;
          end else if (entry_take) begin
            entries_waiting <= entries_waiting - 1'b1;
          end
        end

        SWEEP_DRAIN_END: begin
          if ((waiting & busy) == '0) begin
            state      <= SWEEP_IDLE;
            load_floor <= target;
          end
        end

        default: state <= SWEEP_IDLE;
      endcase
    end
  end

  assign sweeping = state != SWEEP_IDLE;

endmodule
