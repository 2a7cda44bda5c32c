// =============================================================================
// hd_age_chk.sv: handshake, record and wheel assertions for hd_age
// =============================================================================

module hd_age_chk
  import hd_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          clear_start,
    input logic          notice_valid,
    input logic          notice_ready,
    input hd_teardown_t  notice,
    input logic          event_valid,
    input logic          event_ready,
    input hd_event_t     event_rec,
    input logic          stat_flow_end,
    input logic          note_valid,
    input logic          note_ready,
    input hd_slot_note_t note,
    input logic          task_valid,
    input logic          task_ready,
    input hd_slot_task_t task_req,
    input logic          mem_req_valid,
    input logic          mem_req_ready,
    input hd_mem_req_t   mem_req
);

  hd_hs_chk #(
      .WIDTH($bits(hd_slot_note_t))
  ) u_note_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(note_valid),
      .ready(note_ready),
      .data (note)
  );

  // Task handshake. A table clear withdraws the task on offer.
  a_task_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(task_valid))
  else $error("task valid is unknown");

  a_task_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      task_valid && !task_ready && !clear_start |=> task_valid)
  else $error("task dropped before ready without a clear");

  a_task_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      task_valid && !task_ready && !clear_start |=> $stable(task_req))
  else $error("task changed while stalled");

  a_task_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) clear_start |=> !task_valid)
  else $error("task offered in the cycle after a clear");

  hd_hs_chk #(
      .WIDTH($bits(hd_mem_req_t))
  ) u_mem_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(mem_req_valid),
      .ready(mem_req_ready),
      .data (mem_req)
  );

  a_task_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      task_valid |-> task_req.kind inside {TASK_EXPIRY, TASK_RENUMBER, TASK_RET_AGE})
  else $error("task of a kind the wheel never sends");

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
      event_valid |-> event_rec.hdr.kind == EVENT_FLOW_END || (event_rec.hdr.kind == EVENT_ERROR &&
      event_rec.hdr.reason inside {MEMERR_NO_BLOCK, MEMERR_TIMER_LOST}))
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
    .clear_start  (clear_start),
    .notice_valid (teardown.valid),
    .notice_ready (teardown.ready),
    .notice       (teardown.notice),
    .event_valid  (event_out.valid),
    .event_ready  (event_out.ready),
    .event_rec    (event_out.event_rec),
    .stat_flow_end(stat_flow_end),
    .note_valid   (slot_note.valid),
    .note_ready   (slot_note.ready),
    .note         (slot_note.note),
    .task_valid   (slot_task.valid),
    .task_ready   (slot_task.ready),
    .task_req     (slot_task.req),
    .mem_req_valid(mem.req_valid),
    .mem_req_ready(mem.req_ready),
    .mem_req      (mem.req)
);
