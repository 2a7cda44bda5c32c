// =============================================================================
// hd_engine_event.sv: alert and flow-end records of a lane
// =============================================================================

module hd_engine_event
  import hd_pkg::*;
(
    input hd_alert_e                  alert_code,
    input hd_key_t                    key,
    input logic       [FLOW_ID_W-1:0] flow_id,
    input logic       [         31:0] slot_word,
    input logic                       dir,
    input logic       [    SEQ_W-1:0] seq,
    input logic       [    LEN_W-1:0] length,
    input logic       [   TIME_W-1:0] timestamp,
    // Only the fields of a flow-end record are read
    /* verilator lint_off UNUSEDSIGNAL */
    input hd_record_t                 old_record,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [   TIME_W-1:0] now,

    output hd_event_t alert_event,
    output hd_event_t reuse_event
);

  hd_alert_body_t alert_body;
  hd_end_body_t   reuse_body;

  always_comb begin
    alert_body              = '0;
    alert_body.key          = key;
    alert_body.dir          = 8'(dir);
    alert_body.seq          = seq;
    alert_body.length       = SEQ_W'(length);

    alert_event             = '0;
    alert_event.hdr.kind    = EVENT_ALERT;
    alert_event.hdr.reason  = alert_code;
    alert_event.hdr.flags   = 16'(dir);
    alert_event.hdr.slot    = slot_word;
    alert_event.hdr.flow_id = flow_id;
    alert_event.hdr.time_ns = timestamp;
    alert_event.body        = alert_body;
  end

  // Flow-end record of the record that a completed handshake replaces. Its
  // byte counts and last time are filled in by the lane a cycle later.
  always_comb begin
    reuse_body                = '0;
    reuse_body.key            = old_record.key_line.key;
    reuse_body.first_time     = old_record.key_line.created;
    reuse_body.dir0.packets   = old_record.state_line.dir0.packets;
    reuse_body.dir0.tcp_flags = old_record.state_line.dir0.tcp_flags;
    reuse_body.dir1.packets   = old_record.state_line.dir1.packets;
    reuse_body.dir1.tcp_flags = old_record.state_line.dir1.tcp_flags;

    reuse_event               = '0;
    reuse_event.hdr.kind      = EVENT_FLOW_END;
    reuse_event.hdr.reason    = END_REUSE;
    reuse_event.hdr.slot      = slot_word;
    reuse_event.hdr.flow_id   = old_record.key_line.flow_id;
    reuse_event.hdr.time_ns   = now;
    reuse_event.body          = reuse_body;
  end

endmodule
