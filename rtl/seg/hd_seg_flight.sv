// =============================================================================
// hd_seg_flight.sv: held frames whose copy is still running
// =============================================================================

module hd_seg_flight
  import hd_pkg::*;
  import hd_seg_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    // Copies in hold order
    input  logic               issue,
    input  logic [CHUNK_W-1:0] issue_chunk,
    input  logic               done,
    // Record reads of the read-back walker
    input  logic               query,
    input  logic [CHUNK_W-1:0] query_chunk,
    output logic               pending
);

  // ---------------------------------------------------------------------------
  // Copies in flight
  // ---------------------------------------------------------------------------

  logic [  COPY_FLIGHT-1:0]              busy;
  logic [  COPY_FLIGHT-1:0][CHUNK_W-1:0] first;
  logic [COPY_FLIGHT_W-1:0]              issue_index;
  logic [COPY_FLIGHT_W-1:0]              done_index;
  // Read by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  COPY_FLIGHT_W:0]              count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy        <= '0;
      issue_index <= '0;
      done_index  <= '0;
      count       <= '0;
    end else begin
      if (issue) begin
        busy[issue_index] <= 1'b1;
        issue_index <= issue_index + 1'b1;
      end
      if (done) begin
        busy[done_index] <= 1'b0;
        done_index <= done_index + 1'b1;
      end
      count <= count + (COPY_FLIGHT_W + 1)'(issue) - (COPY_FLIGHT_W + 1)'(done);
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      first[issue_index] <= issue_chunk;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------

  // A copy that ends in the cycle of the read no longer counts, as the
  // record is used in the cycle after. A frame issued in that cycle can't
  // be read yet, because its read-back job leaves a later S4.
  logic [COPY_FLIGHT-1:0] match;

  for (genvar entry = 0; entry < COPY_FLIGHT; entry++) begin : g_match
    assign match[entry] = busy[entry] && first[entry] == query_chunk &&
        !(done && done_index == COPY_FLIGHT_W'(entry));
  end

  always_ff @(posedge clk) begin
    if (query) begin
      pending <= match != '0;
    end
  end

endmodule
