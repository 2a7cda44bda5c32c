// =============================================================================
// hd_age.sv: teardown notices to flow-end records
// =============================================================================

module hd_age
  import hd_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [TIME_W-1:0] time_ns,

    hd_teardown_if.dst teardown,
    hd_event_if.src    event_out,

    output logic stat_flow_end
);

  localparam logic [31:0] NO_SLOT = 32'hFFFF_FFFF;

  // ---------------------------------------------------------------------------
  // Notice
  // ---------------------------------------------------------------------------

  // Only the fields of the flow-end record are read
  /* verilator lint_off UNUSEDSIGNAL */
  hd_teardown_t   notice;
  hd_state_line_t state_line;
  hd_key_line_t   key_line;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           take;
  logic           established;
  logic           reported;

  assign notice         = teardown.notice;
  assign state_line     = notice.record.state_line;
  assign key_line       = notice.record.key_line;

  // A record that was never inserted belongs to a half-open flow unless the
  // handshake completed, which shows as an ACK seen in each direction: the
  // responder's SYN-ACK and the initiator's third segment
  assign established    = state_line.dir0.tcp_flags[TCP_ACK] && state_line.dir1.tcp_flags[TCP_ACK];
  assign reported       = notice.slot_valid || established;

  assign teardown.ready = rst_n && (!event_out.valid || event_out.ready);
  assign take           = teardown.valid && teardown.ready;

  // ---------------------------------------------------------------------------
  // Flow-end record
  // ---------------------------------------------------------------------------

  hd_event_hdr_t header;
  hd_end_body_t  body;

  always_comb begin
    header              = '0;
    header.kind         = EVENT_FLOW_END;
    header.reason       = notice.reason;
    header.slot         = notice.slot_valid ? 32'(notice.slot) : NO_SLOT;
    header.flow_id      = key_line.flow_id;
    header.time_ns      = time_ns;

    body                = '0;
    body.key            = key_line.key;
    body.first_time     = key_line.created;
    body.last_time      = state_line.last_time;
    body.dir0.packets   = state_line.dir0.packets;
    body.dir0.bytes     = 64'(state_line.dir0.bytes);
    body.dir0.tcp_flags = state_line.dir0.tcp_flags;
    body.dir1.packets   = state_line.dir1.packets;
    body.dir1.bytes     = 64'(state_line.dir1.bytes);
    body.dir1.tcp_flags = state_line.dir1.tcp_flags;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_out.valid <= 1'b0;
    end else if (take) begin
      event_out.valid <= reported;
    end else if (event_out.ready) begin
      event_out.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take && reported) begin
      event_out.event_rec <= '{hdr: header, body: body};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_flow_end <= 1'b0;
    end else begin
      stat_flow_end <= take && reported;
    end
  end

endmodule
