// =============================================================================
// hd_bind_chk.sv: handshake, ordering and entry assertions for hd_bind
// =============================================================================

module hd_bind_chk
  import hd_pkg::*;
#(
    parameter int WB_ENTRIES = 16
) (
    input logic clk,
    input logic rst_n,

    // Completions
    input logic          [ENGINES-1:0] cpl_valid,
    input logic          [ENGINES-1:0] cpl_ready,
    input hd_cpl_t       [ENGINES-1:0] cpl_data,
    input logic                        release_valid,
    input logic                        release_ready,
    input hd_release_t                 release_rel,
    input logic                        ref_valid,
    input logic                        ctl_valid,
    input logic                        head_pop,
    input logic                        head_has_frame,
    input hd_task_kind_e               head_kind,
    input logic                        head_readback,

    // Write-back ports
    input logic                           cmd_valid,
    input logic                           cmd_ready,
    input hd_wb_cmd_t                     cmd,
    input logic            [ ENGINES-1:0] snap_req_valid,
    input logic            [ ENGINES-1:0] snap_req_ready,
    input logic            [ENGINE_W-1:0] snap_req_engine,
    input logic            [  CELL_W-1:0] snap_req_cell,
    input logic            [ ENGINES-1:0] snap_rsp_valid,
    input logic                           mem_req_valid,
    input logic                           mem_req_ready,
    input hd_mem_req_t                    mem_req,
    input logic                           ftab_req_valid,
    input logic                           ftab_req_ready,
    input hd_ftab_wb_t                    ftab_req,
    input logic                           ftab_rsp_valid,
    // Only the answer's engine and cell are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input hd_ftab_wb_rsp_t                ftab_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           teardown_valid,
    input logic                           teardown_ready,
    input hd_teardown_t                   teardown_notice,
    input logic                           note_valid,
    input logic                           note_ready,
    input logic [HOLDER_W+FLOW_ID_W+SLOT_W-1:0] note_data,
    input logic                           done_valid,

    // Write-back internals
    input logic                  waiting_valid,
    input logic                  waiting_ready,
    input logic                  request_fire,
    input logic                  mem_queue_ready,
    input logic                  table_queue_ready,
    input logic                  notice_queue_ready,
    input logic                  again_push,
    input logic                  again_queue_ready,
    input logic                  job_done_valid,
    input logic                  job_done_found,
    input logic                  decide_to_mem,
    input logic                  decide_to_table,
    input logic                  decide_to_age,
    input logic                  answer_waited,
    input logic [WB_ENTRIES-1:0] busy,
    input logic [WB_ENTRIES-1:0] result_ready,
    input logic [  ENGINE_W-1:0] answer_engine,
    input logic [    CELL_W-1:0] answer_cell,
    input logic                  follow_push,
    input logic                  follow_queue_ready,
    input logic                  follow_park,
    input logic                  answer_parked
);

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    hd_hs_chk #(
        .WIDTH($bits(hd_cpl_t))
    ) u_cpl_hs (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(cpl_valid[engine]),
        .ready(cpl_ready[engine]),
        .data (cpl_data[engine])
    );

    a_cpl_engine :
    assert property (@(posedge clk) disable iff (!rst_n)
        cpl_valid[engine] |-> cpl_data[engine].engine == ENGINE_W'(engine))
    else $error("completion on engine %0d names another engine", engine);

    hd_hs_chk #(
        .WIDTH(ENGINE_W + CELL_W)
    ) u_snap_hs (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(snap_req_valid[engine]),
        .ready(snap_req_ready[engine]),
        .data ({snap_req_engine, snap_req_cell})
    );
  end

  hd_hs_chk #(
      .WIDTH($bits(hd_release_t))
  ) u_release_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(release_valid),
      .ready(release_ready),
      .data (release_rel)
  );

  hd_hs_chk #(
      .WIDTH($bits(hd_wb_cmd_t))
  ) u_cmd_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cmd_valid),
      .ready(cmd_ready),
      .data (cmd)
  );

  hd_hs_chk #(
      .WIDTH($bits(hd_mem_req_t))
  ) u_mem_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(mem_req_valid),
      .ready(mem_req_ready),
      .data (mem_req)
  );

  hd_hs_chk #(
      .WIDTH($bits(hd_ftab_wb_t))
  ) u_ftab_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(ftab_req_valid),
      .ready(ftab_req_ready),
      .data (ftab_req)
  );

  hd_hs_chk #(
      .WIDTH($bits(hd_teardown_t))
  ) u_teardown_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(teardown_valid),
      .ready(teardown_ready),
      .data (teardown_notice)
  );

  hd_hs_chk #(
      .WIDTH(HOLDER_W + FLOW_ID_W + SLOT_W)
  ) u_note_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(note_valid),
      .ready(note_ready),
      .data (note_data)
  );

  // ---------------------------------------------------------------------------
  // Completion order
  // ---------------------------------------------------------------------------

  logic popped_frame;

  always_ff @(posedge clk) begin
    popped_frame <= head_pop && head_has_frame;
  end

  // R8: the reference of a frame follows the accepted release
  a_ref_after_release :
  assert property (@(posedge clk) disable iff (!rst_n) ref_valid && popped_frame |-> $past(
      release_valid && release_ready
  ))
  else $error("reference returned before its release was accepted");

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cpl_valid & cpl_ready))
  else $error("two completions taken in one cycle");

  a_ctl_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_pop && !head_readback && head_kind != TASK_RELEASE |=> ref_valid && (ctl_valid == ($past(
      head_kind
  ) != TASK_PACKET)))
  else $error("control outcome does not follow the completion kind");

  // A RELEASE completion ends a job of the write-back and holds no reference
  a_job_no_ref :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_pop && !head_readback && head_kind == TASK_RELEASE |=> !ref_valid && !ctl_valid)
  else $error("job completion returned a reference or a control outcome");

  a_readback_no_ref :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_pop && head_readback |=> !ref_valid && !ctl_valid)
  else $error("read-back completion returned a reference or a control outcome");

  // ---------------------------------------------------------------------------
  // Write-back entries
  // ---------------------------------------------------------------------------

  a_snap_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(snap_rsp_valid))
  else $error("two snapshot responses in one cycle");

  a_snap_expected :
  assert property (@(posedge clk) disable iff (!rst_n) snap_rsp_valid != '0 |-> waiting_valid)
  else $error("snapshot response without a request");

  a_queues_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!request_fire || waiting_ready) && (!decide_to_mem || mem_queue_ready) &&
      (!decide_to_table || table_queue_ready) && (!decide_to_age || notice_queue_ready) &&
      (!again_push || again_queue_ready) && (!follow_push || follow_queue_ready))
  else $error("entry queue refused a push");

  a_job_done_entry :
  assert property (@(posedge clk) disable iff (!rst_n) job_done_valid |-> job_done_found)
  else $error("job ended on a cell without a write-back waiting for it");

  a_ftab_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftab_rsp_valid |-> answer_waited && ftab_rsp.engine == answer_engine &&
      ftab_rsp.cell_index == answer_cell)
  else $error("flow table answer names no operation in flight, or another cell");

  a_result_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (result_ready & ~busy) == '0)
  else $error("result for a free entry");

  a_done_from_entry :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> $past(result_ready != '0))
  else $error("result sent without a ready entry");

  // A park never holds segments, and only a park sets the parked bit
  a_park_holds_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftab_req_valid && ftab_req.record.state_line.flags.parked |->
      ftab_req.op == WB_HALF_OPEN && !ftab_req.record.state_line.holder_valid)
  else $error("parked context sent with segments or by another operation");

  a_follow_insert :
  assert property (@(posedge clk) disable iff (!rst_n)
      follow_push |-> ftab_rsp.table_full && (follow_park || answer_parked))
  else $error("second operation without a refused or failed insert");

  a_delete_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftab_req_valid && ftab_req.op == WB_DELETE |-> ftab_req.slot_valid)
  else $error("delete without a slot");

endmodule

bind hd_bind hd_bind_chk #(
    .WB_ENTRIES(WB_ENTRIES)
) u_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .cpl_valid          (cpl_valid),
    .cpl_ready          (cpl_ready),
    .cpl_data           (cpl_data),
    .release_valid      (release_out.valid),
    .release_ready      (release_out.ready),
    .release_rel        (release_out.rel),
    .ref_valid          (ref_out.valid),
    .ctl_valid          (ctl_done.valid),
    .head_pop           (u_cpl.head_pop),
    .head_has_frame     (u_cpl.head.has_frame),
    .head_kind          (u_cpl.head.kind),
    .head_readback      (u_cpl.head.readback),
    .cmd_valid          (wb_cmd.valid),
    .cmd_ready          (wb_cmd.ready),
    .cmd                (wb_cmd.cmd),
    .snap_req_valid     (snap_req_valid),
    .snap_req_ready     (snap_req_ready),
    .snap_req_engine    (snap_req_engine),
    .snap_req_cell      (snap_req_cell),
    .snap_rsp_valid     (snap_rsp_valid),
    .mem_req_valid      (mem.req_valid),
    .mem_req_ready      (mem.req_ready),
    .mem_req            (mem.req),
    .ftab_req_valid     (ftab_wb.req_valid),
    .ftab_req_ready     (ftab_wb.req_ready),
    .ftab_req           (ftab_wb.req),
    .ftab_rsp_valid     (ftab_wb.rsp_valid),
    .ftab_rsp           (ftab_wb.rsp),
    .teardown_valid     (teardown.valid),
    .teardown_ready     (teardown.ready),
    .teardown_notice    (teardown.notice),
    .note_valid         (note_valid),
    .note_ready         (note_ready),
    .note_data          ({note_holder, note_flow_id, note_slot}),
    .done_valid         (wb_done.valid),
    .waiting_valid      (u_wb.waiting_valid),
    .waiting_ready      (u_wb.waiting_ready),
    .request_fire       (u_wb.request_fire),
    .mem_queue_ready    (u_wb.mem_queue_ready),
    .table_queue_ready  (u_wb.table_queue_ready),
    .notice_queue_ready (u_wb.notice_queue_ready),
    .again_push         (u_wb.again_push),
    .again_queue_ready  (u_wb.again_queue_ready),
    .job_done_valid     (u_wb.job_done_valid),
    .job_done_found     (u_wb.job_done_found),
    .decide_to_mem      (u_wb.decide_to_mem),
    .decide_to_table    (u_wb.decide_to_table),
    .decide_to_age      (u_wb.decide_to_age),
    .answer_waited      (u_wb.table_sent[u_wb.answer_id]),
    .busy               (u_wb.busy),
    .result_ready       (u_wb.result_ready),
    .answer_engine      (u_wb.entry[u_wb.answer_id].engine),
    .answer_cell        (u_wb.entry[u_wb.answer_id].cell_index),
    .follow_push        (u_wb.follow_push),
    .follow_queue_ready (u_wb.follow_queue_ready),
    .follow_park        (u_wb.follow_park),
    .answer_parked      (u_wb.record[u_wb.answer_id].state_line.flags.parked)
);
