// =============================================================================
// tb_top_ret_alert_length.sv: retained-copy alert lengths across the scan point
// =============================================================================

`timescale 1ns / 1ps

`include "dv/top/env/hd_tb_test.svh"

module tb_top_ret_alert_length;
  `HD_TOP_HARNESS(#(.MAX_CYCLES(1_000_000)))

  `include "dv/top/tests/hd_ref_test.svh"
  `include "dv/top/tests/hd_ret_test.svh"

  localparam int STREAM_BYTES  = 2000;
  localparam int SEGMENT_BYTES = 500;
  localparam int EXTRA_BYTES   = 600;

  // Straddles as bytes below and at or above the scan point
  localparam int STRADDLES = 5;
  localparam int BELOW[STRADDLES] = '{217, 1, 1, 300, 300};
  localparam int ABOVE[STRADDLES] = '{26, 1, 600, 1, 600};

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  class resend_case;
    string      name;
    int         first;
    int         length;
    bit         from_server;
    bit         changed;
    bit         read_error;
    int         changed_at;
    hd_ref_conn conn;
    bytes_t     stream;
    int         dir;
    bit  [31:0] flow_id;
    bit  [31:0] seq;
    int         id;

    function int compared();
      return (first + length < STREAM_BYTES) ? length : STREAM_BYTES - first;
    endfunction

    function bit conflict();
      return changed && !read_error;
    endfunction
  endclass

  resend_case cases[$];

  function automatic void add_case(string name, int first, int length, bit from_server,
                                   bit changed, bit read_error = 1'b0);
    resend_case c = new();
    hd_ref_pkt ends = new();
    int number = cases.size();
    c.name        = $sformatf("%s, %s", name, from_server ? "responder" : "initiator");
    c.first       = first;
    c.length      = length;
    c.from_server = from_server;
    c.changed     = changed;
    c.read_error  = read_error;
    c.changed_at  = $urandom_range(0, c.compared() - 1);
    ends.ipv6     = (number % 3 == 2);
    ends.src      = ends.ipv6 ? {96'h2001_0DB8_0000_0000_0000_00A1, 32'(number)} :
        128'(32'h0AD0_0000 + number);
    ends.dst      = ends.ipv6 ? {96'h2001_0DB8_0000_0000_0000_00A2, 32'd1} :
        128'(32'h0AD1_0001);
    ends.sport    = 16'(41000 + number);
    ends.dport    = 16'd443;
    c.conn        = new(ends, $urandom, $urandom);
    c.stream      = ref_filler(STREAM_BYTES + EXTRA_BYTES);
    c.dir         = int'(ref_parse(c.conn.syn(), cfg).dir) ^ int'(from_server);
    c.flow_id     = ref_parse(c.conn.syn(), cfg).flow_id;
    c.seq         = (from_server ? c.conn.server_isn : c.conn.client_isn) + 1 + 32'(first);
    cases.push_back(c);
  endfunction

  function automatic void make_cases();
    for (int side = 0; side < 2; side++) begin
      int below = $urandom_range(1, 300);
      int above = $urandom_range(1, 600);
      for (int k = 0; k < STRADDLES; k++) begin
        add_case($sformatf("changed, %0d below and %0d above", BELOW[k], ABOVE[k]),
                 STREAM_BYTES - BELOW[k], BELOW[k] + ABOVE[k], side, 1'b1);
      end
      add_case($sformatf("changed, %0d below and %0d above (drawn)", below, above),
               STREAM_BYTES - below, below + above, side, 1'b1);
      add_case("changed, wholly below", 1500, 300, side, 1'b1);
      add_case("changed, ending at the scan point", 1783, 217, side, 1'b1);
      add_case("equal, 217 below and 26 above", 1783, 243, side, 1'b0);
      add_case("read error, 217 below and 26 above", 1783, 243, side, 1'b0, 1'b1);
    end
  endfunction

  function automatic bytes_t resend_of(resend_case c);
    bytes_t payload;
    for (int i = 0; i < c.length; i++) payload.push_back(c.stream[c.first+i]);
    if (c.changed) payload[c.changed_at] ^= 8'h01;
    return c.conn.data_at(c.from_server, payload, c.first);
  endfunction

  // ---------------------------------------------------------------------------
  // Retained-store read errors
  // ---------------------------------------------------------------------------

  localparam longint unsigned STORE_PAGES = 64'd1 << 20;
  localparam bit [39:0] RETAIN_END = RETAIN_BASE + 40'(5 * 1024 * STORE_PAGES);

  bit arm_read = 1'b0;
  bit [39:0] failed_line = '0;

  always @(posedge h.clk) begin
    if (arm_read && h.m_axi_hbm_arvalid && h.m_axi_hbm_arready &&
        h.m_axi_hbm_araddr >= RETAIN_BASE && h.m_axi_hbm_araddr < RETAIN_END) begin
      h.hbm_inject_error(h.m_axi_hbm_araddr, 1'b0, 1);
      failed_line = h.m_axi_hbm_araddr;
      arm_read = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Records read from the event ring
  // ---------------------------------------------------------------------------

  typedef struct {
    int        kind;
    int        reason;
    int        flags;
    bit [31:0] flow_id;
    bit [31:0] length;
    bit [31:0] seq;
    int        dir;
  } record_t;

  record_t records[$];

  // Fields at the byte offsets of the Interface specification, section 5.3
  task automatic read_records();
    bytes_t data;
    int produced;
    h.host_read(evt_prod(), 4, data);
    produced = le32(data);
    records.delete();
    for (int at = 0; at < produced; at += 128) begin
      record_t value;
      h.host_read(evt_base() + 64'(at), 128, data);
      value.kind    = int'(data[0]);
      value.reason  = int'(data[1]);
      value.flags   = int'({data[3], data[2]});
      value.flow_id = 32'(le32(data, 12));
      value.length  = 32'(le32(data, 24));
      value.seq     = 32'(le32(data, 28));
      value.dir     = int'(data[32]);
      records.push_back(value);
    end
  endtask

  function automatic void check_alerts(resend_case c, int reason, int want, int length);
    int found = 0;
    foreach (records[r]) begin
      record_t value = records[r];
      if (value.kind != EVENT_ALERT || value.reason != reason || value.flow_id != c.flow_id) continue;
      found++;
      if (value.seq != c.seq || value.length != 32'(length) || value.dir != c.dir ||
          value.flags != c.dir) begin
        sb.error($sformatf(
                 "%s: alert of reason %0d has sequence %08x, length %0d, direction %0d, flags %04x; expected %08x, %0d, %0d, %04x",
                 c.name, reason, value.seq, value.length, value.dir, value.flags, c.seq, length,
                 c.dir, c.dir));
      end
    end
    if (found != want) begin
      sb.error($sformatf("%s: %0d alerts of reason %0d, expected %0d", c.name, found, reason, want));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  task automatic run();
    bit [31:0] value;
    bit [31:0] err_status;
    bit sent[int];
    int conflicts = 0;
    int read_errors = 0;
    int error_records = 0;
    h.reset_dut();
    ref_start(10);
    model.retain = retain_model(RETAIN_WINDOW_MAX, STORE_PAGES);

    // The store keeps its reset configuration
    h.csr_read(CSR_RETAIN_WINDOW, value);
    if (value != RETAIN_WINDOW_MAX) sb.error($sformatf("RETAIN_WINDOW reads %0d", value));
    h.csr_read(CSR_RETAIN_PAGES, value);
    if (value != 32'(STORE_PAGES)) sb.error($sformatf("RETAIN_PAGES reads %0d", value));

    // Handshakes and 2,000 bytes in order, none acknowledged
    make_cases();
    foreach (cases[n]) begin
      resend_case c = cases[n];
      put(c.conn.syn());
      put(c.conn.syn_ack());
      put(c.conn.ack());
      for (int at = 0; at < STREAM_BYTES; at += SEGMENT_BYTES) begin
        put(c.conn.data(c.from_server, c.stream[at:at+SEGMENT_BYTES-1]));
      end
    end
    settle(1000);

    // Resends compared with a readable copy, eight at a time, because a
    // resend that finds 16 comparisons in progress is dropped as busy
    begin
      int queued = 0;
      foreach (cases[n]) begin
        if (cases[n].read_error) continue;
        cases[n].id = next_id;
        put(resend_of(cases[n]));
        queued++;
        if (queued % 8 == 0) settle(1000);
      end
    end
    settle(1000);

    // One at a time, so that the first read of the store after arming is
    // the comparison's own
    foreach (cases[n]) begin
      if (!cases[n].read_error) continue;
      cases[n].id = next_id;
      arm_read = 1'b1;
      put(resend_of(cases[n]));
      settle(1000);
      if (arm_read) sb.error($sformatf("%s: no read of the retained store", cases[n].name));
      else sb.note($sformatf("%s: line %010x answered SLVERR", cases[n].name, failed_line));
      arm_read = 1'b0;
      model.retain.read_errors[cases[n].id] = 1'b1;
    end

    ret_check(1'b0, 1'b1);

    // The same outcomes, read from the ring and the registers
    read_records();
    foreach (h.tx_frames[i]) sent[h.tx_frames[i].id] = 1'b1;
    foreach (cases[n]) begin
      resend_case c = cases[n];
      check_alerts(c, ALERT_CONFLICT, c.conflict() ? 1 : 0, c.length);
      check_alerts(c, ALERT_GAP, c.read_error ? 1 : 0, c.compared());
      if (c.conflict() && sent.exists(c.id)) sb.error({c.name, ": changed resend forwarded"});
      if (!c.conflict() && !sent.exists(c.id)) sb.error({c.name, ": resend not forwarded"});
      if (c.conflict()) conflicts++;
      if (c.read_error) read_errors++;
    end
    foreach (records[r]) begin
      if (records[r].kind == EVENT_ERROR && records[r].reason == MEMERR_HBM_READ) error_records++;
    end
    if (error_records != read_errors) begin
      sb.error($sformatf("%0d read-error records, expected %0d", error_records, read_errors));
    end
    read_retain_counters();
    if (retain_counters[INDEX_RETAIN_CONFLICTS-INDEX_RETAIN_WINDOW_DROPS] != conflicts) begin
      sb.error($sformatf("RETAIN_CONFLICTS %0d, expected %0d",
                         retain_counters[INDEX_RETAIN_CONFLICTS-INDEX_RETAIN_WINDOW_DROPS],
                         conflicts));
    end
    read_counters();
    if (counters[CNT_MEM_ERRORS] != read_errors) begin
      sb.error($sformatf("MEM_ERRORS %0d, expected %0d", counters[CNT_MEM_ERRORS], read_errors));
    end
    h.csr_read(CSR_ERR_STATUS, err_status);
    if (!err_status[ERRST_HBM_READ]) sb.error($sformatf("ERR_STATUS %08x", err_status));
    sb.note($sformatf("%0d resends, %0d conflicts, %0d read errors, %0d records", cases.size(),
                      conflicts, read_errors, records.size()));
    ref_finish();
  endtask

  `HD_TOP_RUN
endmodule
