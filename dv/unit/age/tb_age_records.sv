// =============================================================================
// tb_age_records.sv: flow-end record fields and the half-open rule
// =============================================================================

// Notices with random records go in; every record that comes out is compared
// byte by byte with the layout of the event ring's flow-end record.
module tb_age_records;
  import hd_pkg::*;

  localparam string TEST = "age_records";
  localparam int NOTICES = 300;
  localparam longint WATCHDOG_CYCLES = 100000;

  logic                clk = 1'b0;
  logic                rst_n;
  logic   [TIME_W-1:0] time_ns;
  logic                stat_flow_end;
  longint              cycle = 0;
  int                  errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("RESULT: FAIL %s watchdog", TEST);
      $finish;
    end
  end

  assign time_ns = 64'h1_0000_0000 + 64'(cycle) * 2;

  hd_teardown_if notice_bus ();
  hd_event_if event_bus ();
  hd_slot_note_if slot_note ();
  hd_slot_task_if slot_task ();
  hd_ctl_done_if done_ftab ();
  hd_ctl_done_if done_bind ();
  hd_mem_if mem ();
  hd_ret_age_if ret_age ();
  hd_cfg_t                  cfg;

  // The wheel stays stopped and sees no notice, so it makes no request
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [    LOAD_W-1:0] load_floor;
  logic                     clear_busy;
  logic                     stat_entry_lost;
  logic                     stat_expiry_task;
  logic                     stat_renumber_task;
  logic    [RET_TICK_W-1:0] ret_tick;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cfg = '0;
  assign slot_note.valid = 1'b0;
  assign slot_note.note = '0;
  assign slot_task.ready = 1'b0;
  assign done_ftab.valid = 1'b0;
  assign done_ftab.done = '0;
  assign done_bind.valid = 1'b0;
  assign done_bind.done = '0;
  assign mem.req_ready = 1'b0;
  assign mem.rsp_valid = 1'b0;
  assign mem.rsp = '0;
  assign ret_age.ready = 1'b1;

  always @(posedge clk) begin
    if (rst_n && ret_age.valid) fail("release of a span without a task");
  end

  hd_age u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_ns           (time_ns),
      .cfg               (cfg),
      .load_number       ('0),
      .clear_start       (1'b0),
      .clear_busy        (clear_busy),
      .teardown          (notice_bus),
      .event_out         (event_bus),
      .slot_note         (slot_note),
      .slot_task         (slot_task),
      .ctl_done_ftab     (done_ftab),
      .ctl_done_bind     (done_bind),
      .mem               (mem),
      .ret_age           (ret_age),
      .load_floor        (load_floor),
      .ret_tick          (ret_tick),
      .stat_flow_end     (stat_flow_end),
      .stat_entry_lost   (stat_entry_lost),
      .stat_expiry_task  (stat_expiry_task),
      .stat_renumber_task(stat_renumber_task)
  );

  always @(posedge clk) begin
    if (rst_n && (mem.req_valid || slot_task.valid)) fail("request from a stopped wheel");
  end

  task automatic fail(string message);
    errors++;
    $display("ERROR %s: %s (cycle %0d)", TEST, message, cycle);
  endtask

  // ---------------------------------------------------------------------------
  // Expected bytes of a record, from the event ring's layout
  // ---------------------------------------------------------------------------

  typedef byte unsigned record_bytes_t[128];

  function automatic void put(ref record_bytes_t data, input int offset, input int count,
                              input logic [383:0] value);
    for (int index = 0; index < count; index++) begin
      data[offset+index] = value[8*index+:8];
    end
  endfunction

  // The byte counts come from the scan points and the last time from the
  // stored bits [49:10], read at the record's own time
  function automatic record_bytes_t expected_bytes(hd_teardown_t notice, logic [63:0] at_ns);
    record_bytes_t  data;
    hd_state_line_t line;
    hd_key_line_t   key_line;
    line = notice.record.state_line;
    key_line = notice.record.key_line;
    foreach (data[index]) data[index] = 8'h00;
    data[0] = 8'd4;
    data[1] = notice.reason;
    put(data, 8, 4, notice.slot_valid ? 384'(notice.slot) : 384'hFFFF_FFFF);
    put(data, 12, 4, 384'(key_line.flow_id));
    // Direction blocks: spare 3, flags 1, bytes 8, packets 4
    data[24+3] = line.dir0.tcp_flags;
    put(data, 24 + 4, 8, 384'(dir_bytes(line.dir0)));
    put(data, 24 + 12, 4, 384'(line.dir0.packets));
    data[40+3] = line.dir1.tcp_flags;
    put(data, 40 + 4, 8, 384'(dir_bytes(line.dir1)));
    put(data, 40 + 12, 4, 384'(line.dir1.packets));
    put(data, 56, 8, 384'(line_time(line.last_time, at_ns)));
    put(data, 64, 8, 384'(key_line.created));
    // Key byte 0 is the most significant byte of the 41-byte field
    for (int index = 0; index < KEY_BYTES; index++) begin
      data[72+KEY_BYTES-1-index] = key_line.key[KEY_W-1-8*index-:8];
    end
    return data;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and scoreboard
  // ---------------------------------------------------------------------------

  hd_teardown_t sent        [$];
  hd_teardown_t expected    [$];
  longint       sent_cycle  [$];
  int           records = 0;
  int           counted = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_bus.ready <= 1'b0;
    end else begin
      event_bus.ready <= $urandom_range(99) < 60;
      if (stat_flow_end) counted++;
      if (event_bus.valid && event_bus.ready) begin
        logic [EVENT_W-1:0] image;
        record_bytes_t want;
        hd_teardown_t notice;
        longint stamp;
        image = {event_bus.event_rec.body, event_bus.event_rec.hdr};
        records++;
        if (expected.size() == 0) begin
          fail("record without a reported notice");
        end else begin
          notice = expected.pop_front();
          stamp  = longint'(image[128+:64]);
          want   = expected_bytes(notice, stamp);
          if (stamp < 64'h1_0000_0000 || stamp > longint'(time_ns)) begin
            fail($sformatf("record time %0d outside the run", stamp));
          end
          for (int index = 0; index < 128; index++) begin
            if (index >= 16 && index < 24) continue;
            if (image[8*index+:8] != want[index]) begin
              fail($sformatf(
                   "record %0d byte %0d is %h, expected %h",
                   records,
                   index,
                   image[8*index+:8],
                   want[index]
                   ));
              break;
            end
          end
        end
      end
    end
  end

  initial begin
    int reported = 0;
    void'($urandom(41));
    rst_n = 1'b0;
    notice_bus.valid = 1'b0;
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int index = 0; index < NOTICES; index++) begin
      hd_teardown_t notice;
      bit ack0;
      bit ack1;
      for (int word = 0; word < $bits(hd_teardown_t) / 32; word++) begin
        notice[32*word+:32] = $urandom();
      end
      // A FIN that takes the sequence sum below zero borrows from the wrap
      // count, and a direction whose ISN is all ones counts without isn_valid
      case (index % 5)
        1: begin
          notice.record.state_line.dir0.flags.isn_valid = 1'b1;
          notice.record.state_line.dir0.flags.fin_seen = 1'b1;
          notice.record.state_line.dir0.next_seq = notice.record.state_line.dir0.isn + 1'b1;
        end
        2: begin
          notice.record.state_line.dir1.flags.isn_valid = 1'b0;
          notice.record.state_line.dir1.isn = '1;
        end
        default: ;
      endcase
      notice.reason = hd_end_reason_e'($urandom_range(1, 4));
      notice.slot_valid = $urandom_range(1);
      ack0 = $urandom_range(1);
      ack1 = $urandom_range(1);
      notice.record.state_line.dir0.tcp_flags[TCP_ACK] = ack0;
      notice.record.state_line.dir1.tcp_flags[TCP_ACK] = ack1;
      // A record that was never inserted and never saw the handshake end is half-open
      if (notice.slot_valid || (ack0 && ack1)) begin
        expected.push_back(notice);
        reported++;
      end
      // Drive between edges; ready is sampled in the middle of the cycle
      @(negedge clk);
      notice_bus.notice = notice;
      notice_bus.valid  = 1'b1;
      while (!notice_bus.ready) @(negedge clk);
      @(negedge clk);
      notice_bus.valid = 1'b0;
      repeat ($urandom_range(2)) @(negedge clk);
    end

    repeat (200) @(posedge clk);
    if (expected.size() != 0) fail($sformatf("%0d records missing", expected.size()));
    if (records != reported) fail($sformatf("%0d records, expected %0d", records, reported));
    if (counted != reported) fail($sformatf("flow-end count %0d, expected %0d", counted, reported));
    if (reported == 0 || reported == NOTICES) fail("stimulus did not mix half-open flows");
    if (errors == 0) begin
      $display("RESULT: PASS %s", TEST);
    end else begin
      $display("RESULT: FAIL %s %0d errors", TEST, errors);
    end
    $finish;
  end

endmodule
