// =============================================================================
// hd_age_mem_chk.sv: timer port field queue assertions
// =============================================================================

module hd_age_mem_chk (
    input logic clk,
    input logic rst_n,
    input logic field_push,
    input logic tail_taken,
    input logic record_load,
    input logic field_hazard
);

  a_field_room :
  assert property (@(posedge clk) disable iff (!rst_n) field_push |-> !tail_taken)
  else $error("timer field pushed into a full queue");

  a_record_after_field :
  assert property (@(posedge clk) disable iff (!rst_n) record_load |-> !field_hazard)
  else $error("record read passed a queued timer field write of its slot");

endmodule

bind hd_age_mem hd_age_mem_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .field_push  (field_push),
    .tail_taken  (field_valid[field_tail]),
    .record_load (read_ready),
    .field_hazard(field_hazard)
);
