// =============================================================================
// hd_seg_flight_chk.sv: copies in flight assertions
// =============================================================================

module hd_seg_flight_chk
  import hd_pkg::*;
  import hd_seg_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                issue,
    input logic [    CHUNK_W-1:0]              issue_chunk,
    input logic                                done,
    input logic [COPY_FLIGHT-1:0]              busy,
    input logic [COPY_FLIGHT-1:0][CHUNK_W-1:0] first,
    input logic [COPY_FLIGHT_W:0]              count
);

  logic [COPY_FLIGHT-1:0] same_chunk;

  always_comb begin
    for (int entry = 0; entry < COPY_FLIGHT; entry++) begin
      same_chunk[entry] = busy[entry] && first[entry] == issue_chunk;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) issue |-> 32'(count) < COPY_FLIGHT)
  else $error("a copy was issued with %0d in flight", count);

  assert property (@(posedge clk) disable iff (!rst_n) done |-> count != '0)
  else $error("a copy ended with none in flight");

  // A first chunk is freed only after its copy, so it names one copy at most
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> same_chunk == '0)
  else $error("chunk %0d issued while a copy of it is in flight", issue_chunk);

endmodule

bind hd_seg_flight hd_seg_flight_chk u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .issue      (issue),
    .issue_chunk(issue_chunk),
    .done       (done),
    .busy       (busy),
    .first      (first),
    .count      (count)
);
