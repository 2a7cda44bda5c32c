// =============================================================================
// hd_ret_chk.sv: retained store assertions
// =============================================================================

module hd_ret_chk
  import hd_pkg::*;
  import hd_ret_pkg::*;
#(
    parameter int POOL = 16
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       mem_valid,
    input logic                                       mem_ready,
    input hd_mem_req_t                                mem_req,
    input logic                                       frame_valid,
    input logic                                       frame_ready,
    input logic        [                  PAGE_W-1:0] frame_page,
    input logic        [                  BEAT_W-1:0] frame_beat,
    input logic                                       event_valid,
    input logic                                       event_ready,
    input hd_event_t                                  event_rec,
    input logic        [        $clog2(POOL + 1)-1:0] pool_count,
    input logic        [$clog2(RET_COMPARES + 1)-1:0] compares,
    input logic                                       clear,
    input logic                                       busy,
    input logic                                       intake_valid,
    // Only the span and range fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input hd_ret_req_t                                intake_req
    /* verilator lint_on UNUSEDSIGNAL */
);

  hd_hs_chk #(
      .WIDTH($bits(hd_mem_req_t))
  ) u_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(mem_valid),
      .ready(mem_ready),
      .data (mem_req)
  );

  hd_hs_chk #(
      .WIDTH(PAGE_W + BEAT_W)
  ) u_frame (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(frame_valid),
      .ready(frame_ready),
      .data ({frame_page, frame_beat})
  );

  hd_hs_chk #(
      .WIDTH($bits(hd_event_t))
  ) u_event (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(event_valid),
      .ready(event_ready),
      .data (event_rec)
  );

  a_pool_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pool_count <= ($clog2(POOL + 1))'(POOL))
  else $error("page pool over %0d", POOL);

  a_compare_bound :
  assert property (@(posedge clk) disable iff (!rst_n) compares <= ($clog2(
      RET_COMPARES + 1
  ))'(RET_COMPARES))
  else $error("more than %0d comparisons", RET_COMPARES);

  a_write_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_valid && mem_req.write |-> mem_req.strobe != '0)
  else $error("write without a byte strobe");


  // A give-back names the span its append answered
  a_undo_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_valid && intake_req.op == RET_UNDO |->
      intake_req.span.retainer != '0 && RET_DIST_W'(intake_req.length) <= intake_req.span.ack_distance &&
      intake_req.seq + SEQ_W'(intake_req.length) == intake_req.span.scan_point)
  else $error("give-back of %0d bytes outside its span", intake_req.length);

  // A clear resets the allocators only, so jobs still in flight would free
  // pages into the fresh bitmaps
  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !busy)
  else $error("table clear with a request in progress");

endmodule

bind hd_ret hd_ret_chk #(
    .POOL(POOL)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .mem_valid(mem.req_valid),
    .mem_ready(mem.req_ready),
    .mem_req(mem.req),
    .frame_valid(frame_rd.req_valid),
    .frame_ready(frame_rd.req_ready),
    .frame_page(frame_rd.req_page),
    .frame_beat(frame_rd.req_beat),
    .event_valid(events.valid),
    .event_ready(events.ready),
    .event_rec(events.event_rec),
    .pool_count(pool_count),
    .compares(compares),
    .clear(clear),
    .busy       (intake_valid || decide_valid || respond_valid || write_valid || read_valid ||
                 write_rsp_valid || read_rsp_valid || free_valid || !readers_idle),
    .intake_valid(intake_valid),
    .intake_req(intake_req)
);
