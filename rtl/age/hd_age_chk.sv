// =============================================================================
// hd_age_chk.sv: handshake and record assertions for hd_age
// =============================================================================

module hd_age_chk
  import hd_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         notice_valid,
    input logic         notice_ready,
    input hd_teardown_t notice,
    input logic         event_valid,
    input logic         event_ready,
    input hd_event_t    event_rec,
    input logic         stat_flow_end
);

  hd_hs_chk #(
      .WIDTH($bits(hd_teardown_t))
  ) u_notice_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(notice_valid),
      .ready(notice_ready),
      .data (notice)
  );

  hd_hs_chk #(
      .WIDTH($bits(hd_event_t))
  ) u_event_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(event_valid),
      .ready(event_ready),
      .data (event_rec)
  );

  a_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_valid |-> event_rec.hdr.kind == EVENT_FLOW_END)
  else $error("record of another kind");

  a_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      notice_valid |-> notice.reason inside {END_FIN, END_RST, END_EXPIRY, END_REUSE})
  else $error("notice with an unknown reason");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) stat_flow_end |-> event_valid && !$past(
      event_valid && !event_ready
  ))
  else $error("flow-end count without a new record");

endmodule

bind hd_age hd_age_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .notice_valid (teardown.valid),
    .notice_ready (teardown.ready),
    .notice       (teardown.notice),
    .event_valid  (event_out.valid),
    .event_ready  (event_out.ready),
    .event_rec    (event_out.event_rec),
    .stat_flow_end(stat_flow_end)
);
