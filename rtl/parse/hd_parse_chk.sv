// =============================================================================
// hd_parse_chk.sv: parser ingress, output and alignment assertions
// =============================================================================

module hd_parse_chk
  import hd_pkg::*;
  import hd_parse_pkg::*;
#(
    localparam int LOOKUP_COUNT_W = $clog2(LOOKUP_QUEUE_DEPTH + 1),
    localparam int BYPASS_COUNT_W = $clog2(BYPASS_QUEUE_DEPTH + 1)
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             rx_tvalid,
    input logic                             rx_tready,
    input logic        [        DATA_W-1:0] rx_tdata,
    input logic        [        KEEP_W-1:0] rx_tkeep,
    input logic                             rx_tlast,
    input logic        [     RX_USER_W-1:0] rx_tuser,
    input logic                             frame_valid,
    input logic                             frame_ready,
    input logic                             frame_first,
    input logic                             frame_last,
    input logic        [               6:0] frame_bytes,
    input logic        [        DATA_W-1:0] frame_data,
    input logic                             in_frame,
    input logic                             desc_valid,
    input logic                             lookup_valid,
    input logic                             lookup_ready,
    input hd_lookup_t                       lookup_req,
    input logic                             bypass_valid,
    input logic                             bypass_ready,
    input hd_release_t                      bypass_rel,
    input logic                             lookup_push,
    input logic                             bypass_push,
    input logic                             lookup_in_ready,
    input logic                             bypass_in_ready,
    input logic        [LOOKUP_COUNT_W-1:0] lookup_used,
    input logic        [BYPASS_COUNT_W-1:0] bypass_used,
    input logic        [LOOKUP_COUNT_W-1:0] lookup_count,
    input logic        [BYPASS_COUNT_W-1:0] bypass_count,
    input logic                             header_valid,
    input logic                             join_valid,
    input logic        [   ERR_CLASSES-1:0] stat_err_class
);

  // ---------------------------------------------------------------------------
  // AXI4-Stream slave
  // ---------------------------------------------------------------------------

  a_rx_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rx_tvalid))
  else $error("rx_tvalid is unknown");

  a_rx_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) rx_tvalid && !rx_tready |=> rx_tvalid)
  else $error("rx_tvalid dropped before rx_tready");

  a_rx_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rx_tvalid && !rx_tready |=> $stable(
      {rx_tdata, rx_tkeep, rx_tlast, rx_tuser}
  ))
  else $error("rx payload changed while stalled");

  a_rx_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) rx_tvalid |->
      (rx_tkeep != '0) && (((rx_tkeep + 1'b1) & rx_tkeep) == '0))
  else $error("rx_tkeep is empty or not contiguous from lane 0");

  a_rx_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) rx_tvalid && !rx_tlast |-> &rx_tkeep)
  else $error("rx_tkeep not full on a beat before the last");

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !rx_tready && !frame_valid)
  else $error("ready or valid during reset");

  // ---------------------------------------------------------------------------
  // Frame store writes
  // ---------------------------------------------------------------------------

  a_frame_first :
  assert property (@(posedge clk) disable iff (!rst_n) frame_valid |-> frame_first == !in_frame)
  else $error("frame_wr.first does not mark the first beat");

  a_frame_follows_rx :
  assert property (@(posedge clk) disable iff (!rst_n)
      (frame_valid && frame_ready) == (rx_tvalid && rx_tready))
  else $error("frame_wr and ingress handshakes differ");

  hd_hs_chk #(
      .WIDTH(DATA_W + 9)
  ) u_frame_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(frame_valid),
      .ready(frame_ready),
      .data ({frame_data, frame_first, frame_last, frame_bytes})
  );

  // ---------------------------------------------------------------------------
  // Outputs and queues
  // ---------------------------------------------------------------------------

  hd_hs_chk #(
      .WIDTH($bits(hd_lookup_t))
  ) u_lookup_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(lookup_valid),
      .ready(lookup_ready),
      .data (lookup_req)
  );

  hd_hs_chk #(
      .WIDTH($bits(hd_release_t))
  ) u_bypass_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(bypass_valid),
      .ready(bypass_ready),
      .data (bypass_rel)
  );

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid == (lookup_push || bypass_push) && !(lookup_push && bypass_push))
  else $error("a descriptor without exactly one lookup or bypass entry");

  a_lookup_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_push |-> lookup_in_ready)
  else $error("lookup queue overflow");

  a_bypass_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) bypass_push |-> bypass_in_ready)
  else $error("bypass queue overflow");

  a_lookup_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lookup_used <= LOOKUP_COUNT_W'(LOOKUP_QUEUE_DEPTH)) && (lookup_count <= lookup_used))
  else $error("lookup reservations do not cover the queue");

  a_bypass_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bypass_used <= BYPASS_COUNT_W'(BYPASS_QUEUE_DEPTH)) && (bypass_count <= bypass_used))
  else $error("bypass reservations do not cover the queue");

  a_class_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      stat_err_class
  ) && !stat_err_class[ERR_NONE])
  else $error("error class pulse is not one-hot");

  // ---------------------------------------------------------------------------
  // Header result and stream sum alignment
  // ---------------------------------------------------------------------------

  // A header result waits for its frame's end and is never replaced first
  logic fresh;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh <= 1'b0;
    end else if (header_valid || join_valid) begin
      fresh <= header_valid && !join_valid;
    end
  end

  a_join_has_header :
  assert property (@(posedge clk) disable iff (!rst_n) join_valid |-> header_valid || fresh)
  else $error("frame end reached the join before its header result");

  a_header_not_replaced :
  assert property (@(posedge clk) disable iff (!rst_n) header_valid |-> !fresh)
  else $error("header result replaced before its frame end");

endmodule

bind hd_parse hd_parse_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rx_tvalid      (rx_tvalid),
    .rx_tready      (rx_tready),
    .rx_tdata       (rx_tdata),
    .rx_tkeep       (rx_tkeep),
    .rx_tlast       (rx_tlast),
    .rx_tuser       (rx_tuser),
    .frame_valid    (frame_wr.valid),
    .frame_ready    (frame_wr.ready),
    .frame_first    (frame_wr.first),
    .frame_last     (frame_wr.last),
    .frame_bytes    (frame_wr.bytes),
    .frame_data     (frame_wr.data),
    .in_frame       (in_frame),
    .desc_valid     (desc_wr.valid),
    .lookup_valid   (lookup.valid),
    .lookup_ready   (lookup.ready),
    .lookup_req     (lookup.req),
    .bypass_valid   (bypass.valid),
    .bypass_ready   (bypass.ready),
    .bypass_rel     (bypass.rel),
    .lookup_push    (lookup_push),
    .bypass_push    (bypass_push),
    .lookup_in_ready(lookup_in_ready),
    .bypass_in_ready(bypass_in_ready),
    .lookup_used    (lookup_used),
    .bypass_used    (bypass_used),
    .lookup_count   (lookup_count),
    .bypass_count   (bypass_count),
    .header_valid   (header_valid),
    .join_valid     (join_valid),
    .stat_err_class (stat_err_class)
);
