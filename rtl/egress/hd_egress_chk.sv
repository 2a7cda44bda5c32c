// =============================================================================
// hd_egress_chk.sv: handshake, credit and stream assertions for hd_egress
// =============================================================================

module hd_egress_chk
  import hd_pkg::*;
#(
    parameter  int FRAME_DEPTH   = 8,
    parameter  int BEAT_DEPTH    = 8,
    parameter  int DONE_DEPTH    = 8,
    localparam int INPUTS        = 3,
    localparam int FRAME_COUNT_W = $clog2(FRAME_DEPTH + 1),
    localparam int BEAT_COUNT_W  = $clog2(BEAT_DEPTH + 1),
    localparam int DONE_COUNT_W  = $clog2(DONE_DEPTH + 1)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic        [       INPUTS-1:0] rel_valid,
    input logic        [       INPUTS-1:0] rel_ready,
    input hd_release_t [       INPUTS-1:0] rel_data,
    input logic                            desc_valid,
    input logic                            desc_ready,
    input logic        [     HANDLE_W-1:0] desc_handle,
    input logic                            desc_rsp_valid,
    input logic        [     HANDLE_W-1:0] desc_rsp_handle,
    input logic        [        LEN_W-1:0] desc_rsp_len,
    input logic                            pending_valid,
    input logic        [     HANDLE_W-1:0] pending_handle,
    input logic                            frame_valid,
    input logic                            frame_ready,
    input logic        [       PAGE_W-1:0] frame_page,
    input logic        [       BEAT_W-1:0] frame_beat,
    input logic                            frame_rsp_valid,
    input logic                            tag_valid,
    input logic                            free_valid,
    input logic                            free_ready,
    input logic        [     HANDLE_W-1:0] free_handle,
    input logic                            tx_tvalid,
    input logic                            tx_tready,
    input logic        [       DATA_W-1:0] tx_tdata,
    input logic        [       KEEP_W-1:0] tx_tkeep,
    input logic                            tx_tlast,
    input logic        [    TX_USER_W-1:0] tx_tuser,
    input logic                            pending_room,
    input logic                            frame_room,
    input logic                            tag_room,
    input logic                            beat_room,
    input logic                            done_room,
    input logic                            done_push,
    input logic        [FRAME_COUNT_W-1:0] pending_count,
    input logic        [FRAME_COUNT_W-1:0] frame_count,
    input logic        [ BEAT_COUNT_W-1:0] inflight,
    input logic        [ BEAT_COUNT_W-1:0] beat_count,
    input logic        [ DONE_COUNT_W-1:0] done_inflight,
    input logic        [ DONE_COUNT_W-1:0] done_count
);

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  for (genvar index = 0; index < INPUTS; index++) begin : g_release
    hd_hs_chk #(
        .WIDTH($bits(hd_release_t))
    ) u_release_hs (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(rel_valid[index]),
        .ready(rel_ready[index]),
        .data (rel_data[index])
    );
  end

  hd_hs_chk #(
      .WIDTH(HANDLE_W)
  ) u_desc_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(desc_valid),
      .ready(desc_ready),
      .data (desc_handle)
  );

  hd_hs_chk #(
      .WIDTH(PAGE_W + BEAT_W)
  ) u_frame_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(frame_valid),
      .ready(frame_ready),
      .data ({frame_page, frame_beat})
  );

  hd_hs_chk #(
      .WIDTH(HANDLE_W)
  ) u_free_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(free_valid),
      .ready(free_ready),
      .data (free_handle)
  );

  hd_hs_chk #(
      .WIDTH(DATA_W + KEEP_W + 1 + TX_USER_W)
  ) u_tx_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(tx_tvalid),
      .ready(tx_tready),
      .data ({tx_tdata, tx_tkeep, tx_tlast, tx_tuser})
  );

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> rel_ready == '0 && !desc_valid && !frame_valid &&
      !free_valid && !tx_tvalid)
  else $error("a ready or valid is high in reset");

  // ---------------------------------------------------------------------------
  // Descriptors
  // ---------------------------------------------------------------------------

  a_desc_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_rsp_valid |-> pending_valid && desc_rsp_handle == pending_handle)
  else $error("descriptor answer for handle %0d, expected %0d", desc_rsp_handle, pending_handle);

  a_desc_len :
  assert property (@(posedge clk) disable iff (!rst_n) desc_rsp_valid |-> desc_rsp_len != '0)
  else $error("descriptor of frame %0d has length zero", desc_rsp_handle);

  a_frame_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) frame_rsp_valid |-> tag_valid)
  else $error("frame response without a request");

  // ---------------------------------------------------------------------------
  // Credits: an always-accepted answer must find room
  // ---------------------------------------------------------------------------

  a_pending_room :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid && desc_ready |-> pending_room)
  else $error("pending queue full");

  a_frame_room :
  assert property (@(posedge clk) disable iff (!rst_n) desc_rsp_valid |-> frame_room)
  else $error("frame queue full at a descriptor answer");

  a_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n) frame_valid && frame_ready |-> tag_room)
  else $error("tag queue full");

  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) frame_rsp_valid |-> beat_room)
  else $error("beat queue full at a frame answer");

  a_done_room :
  assert property (@(posedge clk) disable iff (!rst_n) done_push |-> done_room)
  else $error("done queue full");

  a_frame_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (FRAME_COUNT_W + 1)'(pending_count) + (FRAME_COUNT_W + 1)'(frame_count) <=
      (FRAME_COUNT_W + 1)'(FRAME_DEPTH))
  else $error("descriptor credit overrun");

  a_beat_credit :
  assert property (@(posedge clk) disable iff (!rst_n) 
      (BEAT_COUNT_W + 1)'(inflight) + (BEAT_COUNT_W + 1)'(beat_count) <=
      (BEAT_COUNT_W + 1)'(BEAT_DEPTH))
  else $error("beat credit overrun");

  a_done_credit :
  assert property (@(posedge clk) disable iff (!rst_n) 
      (DONE_COUNT_W + 1)'(done_inflight) + (DONE_COUNT_W + 1)'(done_count) <=
      (DONE_COUNT_W + 1)'(DONE_DEPTH))
  else $error("free credit overrun");

  // ---------------------------------------------------------------------------
  // Transmit stream
  // ---------------------------------------------------------------------------

  logic                 in_frame;
  logic [TX_USER_W-1:0] frame_user;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
    end else if (tx_tvalid && tx_tready) begin
      in_frame   <= !tx_tlast;
      frame_user <= tx_tuser;
    end
  end

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_tvalid |-> tx_tkeep[0] && ((tx_tkeep & (tx_tkeep + 1'b1)) == '0))
  else $error("tkeep %h not contiguous from bit 0", tx_tkeep);

  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) tx_tvalid && !tx_tlast |-> tx_tkeep == '1)
  else $error("tkeep not full on a beat before the last");

  a_user_steady :
  assert property (@(posedge clk) disable iff (!rst_n) tx_tvalid && in_frame |->
      tx_tuser == frame_user)
  else $error("tuser changed inside a frame");

endmodule

bind hd_egress hd_egress_chk #(
    .FRAME_DEPTH(FRAME_DEPTH),
    .BEAT_DEPTH (BEAT_DEPTH),
    .DONE_DEPTH (DONE_DEPTH)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rel_valid      (rel_valid),
    .rel_ready      (rel_ready),
    .rel_data       (rel_data),
    .desc_valid     (desc_rd.req_valid),
    .desc_ready     (desc_rd.req_ready),
    .desc_handle    (desc_rd.req_handle),
    .desc_rsp_valid (desc_rd.rsp_valid),
    .desc_rsp_handle(desc_rd.rsp_handle),
    .desc_rsp_len   (desc_rd.rsp_desc.frame_len),
    .pending_valid  (pending_valid),
    .pending_handle (pending_out.handle),
    .frame_valid    (frame_rd.req_valid),
    .frame_ready    (frame_rd.req_ready),
    .frame_page     (frame_rd.req_page),
    .frame_beat     (frame_rd.req_beat),
    .frame_rsp_valid(frame_rd.rsp_valid),
    .tag_valid      (tag_valid),
    .free_valid     (page_free.valid),
    .free_ready     (page_free.ready),
    .free_handle    (page_free.handle),
    .tx_tvalid      (tx_tvalid),
    .tx_tready      (tx_tready),
    .tx_tdata       (tx_tdata),
    .tx_tkeep       (tx_tkeep),
    .tx_tlast       (tx_tlast),
    .tx_tuser       (tx_tuser),
    .pending_room   (pending_room),
    .frame_room     (frame_room),
    .tag_room       (tag_room),
    .beat_room      (beat_room),
    .done_room      (done_room),
    .done_push      (frame_rd.rsp_valid && tag_out.last),
    .pending_count  (pending_count),
    .frame_count    (frame_count),
    .inflight       (inflight),
    .beat_count     (beat_count),
    .done_inflight  (done_inflight),
    .done_count     (done_count)
);
