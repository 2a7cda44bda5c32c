// =============================================================================
// parse_tb.sv: parser testbench body driven by generated case files
// =============================================================================

// Frames and expected descriptors come from dv/tests/gen_parse_cases.py. Each
// descriptor, lookup and bypass release is compared field by field with the
// reference's values. FULL_RATE sends every beat back to back with every
// sink ready and fails on any cycle without ready; otherwise ingress gaps,
// frame store backpressure and slow sinks are random.
module parse_tb
  import hd_pkg::*;
#(
    parameter string CASES     = "dv/tests/cases/parse_main",
    parameter string TEST      = "parse_rate",
    parameter bit    FULL_RATE = 1'b1,
    parameter bit    ENABLE    = 1'b1,
    parameter bit    DISABLED_DROP = 1'b0,
    parameter int    ERR_DROP  = -1
);

  localparam int MAX_FRAMES = 1024;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int REPORT_LIMIT = 20;

  typedef struct {
    hd_err_e              err;
    bit                   full;
    logic                 is_ipv6;
    logic                 is_tcp;
    logic                 dir;
    hd_key_t              key;
    logic [FLOW_ID_W-1:0] flow_id;
    logic [21:0]          bucket1;
    logic [21:0]          bucket2;
    logic [3:0]           fp;
    hd_tcp_hdr_t          tcp;
    logic [7:0]           ttl;
    logic [7:0]           payload_offset;
    logic [LEN_W-1:0]     payload_len;
    logic [LEN_W-1:0]     frame_len;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Case files
  // ---------------------------------------------------------------------------

  hd_cfg_t              cfg;
  int                   frame_count;
  int                   frame_len   [MAX_FRAMES];
  logic    [TIME_W-1:0] frame_time  [MAX_FRAMES];
  int                   frame_first [MAX_FRAMES];
  logic    [DATA_W-1:0] beats       [         $];
  expect_t              expected    [MAX_FRAMES];
  int                   errors = 0;

  task automatic fail(string message);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("ERROR %0t: %s", $time, message);
    end
  endtask

  task automatic read_cases();
    int                         fd;
    int                         fields;
    logic  [              31:0] value   [23];
    logic  [         KEY_W-1:0] key;
    logic  [        DATA_W-1:0] beat;
    logic  [        TIME_W-1:0] time_ns;
    logic  [              31:0] length;
    logic  [              31:0] mask;
    logic  [              31:0] min_ttl;
    logic  [              31:0] drop;
    logic  [TOEPLITZ_KEY_W-1:0] secret;
    string                      banner;

    fd = $fopen({CASES, "_cfg.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s_cfg.hex", CASES);
    fields = $fgets(banner, fd);
    fields = $fscanf(fd, "%h %h %h %h", mask, min_ttl, drop, secret);
    if (fields != 4) $fatal(1, "bad configuration file");
    $fclose(fd);
    cfg = '0;
    cfg.enable = ENABLE;
    cfg.disabled_drop = DISABLED_DROP;
    cfg.field_mask = mask[FIELD_MASK_W-1:0];
    cfg.min_ttl = min_ttl[7:0];
    cfg.err_drop = (ERR_DROP < 0) ? drop[ERR_CLASSES-1:0] : ERR_CLASSES'(ERR_DROP);
    cfg.toeplitz_key = secret;

    fd = $fopen({CASES, "_frames.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s_frames.hex", CASES);
    fields = $fgets(banner, fd);
    fields = $fscanf(fd, "%h", frame_count);
    if (fields != 1 || frame_count > MAX_FRAMES) $fatal(1, "bad frame count");
    for (int frame = 0; frame < frame_count; frame++) begin
      fields = $fscanf(fd, "%h %h", length, time_ns);
      if (fields != 2) $fatal(1, "bad frame header at frame %0d", frame);
      frame_len[frame]   = int'(length);
      frame_time[frame]  = time_ns;
      frame_first[frame] = beats.size();
      for (int index = 0; index < (int'(length) + 63) / 64; index++) begin
        fields = $fscanf(fd, "%h", beat);
        if (fields != 1) $fatal(1, "bad beat at frame %0d", frame);
        beats.push_back(beat);
      end
    end
    $fclose(fd);

    fd = $fopen({CASES, "_expect.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s_expect.hex", CASES);
    fields = $fgets(banner, fd);
    for (int frame = 0; frame < frame_count; frame++) begin
      fields = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          value[0],
          value[1],
          value[2],
          value[3],
          value[4],
          key,
          value[5],
          value[6],
          value[7],
          value[8],
          value[9],
          value[10],
          value[11],
          value[12],
          value[13],
          value[14],
          value[15],
          value[16],
          value[17],
          value[18],
          value[19],
          value[20],
          value[21]
      );
      if (fields != 23) $fatal(1, "bad expected line %0d", frame);
      expected[frame].err              = hd_err_e'(value[0][3:0]);
      expected[frame].full             = value[1][0];
      expected[frame].is_ipv6          = value[2][0];
      expected[frame].is_tcp           = value[3][0];
      expected[frame].dir              = value[4][0];
      expected[frame].key              = key;
      expected[frame].flow_id          = value[5];
      expected[frame].bucket1          = value[6][21:0];
      expected[frame].bucket2          = value[7][21:0];
      expected[frame].fp               = value[8][3:0];
      expected[frame].tcp.seq          = value[9];
      expected[frame].tcp.ack          = value[10];
      expected[frame].tcp.flags        = value[11][7:0];
      expected[frame].tcp.window       = value[12][15:0];
      expected[frame].tcp.wscale_valid = value[13][0];
      expected[frame].tcp.wscale       = value[14][3:0];
      expected[frame].tcp.ts_valid     = value[15][0];
      expected[frame].tcp.ts_value     = value[16];
      expected[frame].tcp.ts_echo      = value[17];
      expected[frame].ttl              = value[18][7:0];
      expected[frame].payload_offset   = value[19][7:0];
      expected[frame].payload_len      = value[20][LEN_W-1:0];
      expected[frame].frame_len        = value[21][LEN_W-1:0];
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                   rx_tvalid = 1'b0;
  logic                   rx_tready;
  logic [     DATA_W-1:0] rx_tdata = '0;
  logic [     KEEP_W-1:0] rx_tkeep = '0;
  logic                   rx_tlast = 1'b0;
  logic [  RX_USER_W-1:0] rx_tuser = '0;
  logic                   stat_rx_frame;
  logic [      LEN_W-1:0] stat_rx_bytes;
  logic                   stat_bypass_frame;
  logic [ERR_CLASSES-1:0] stat_err_class;

  hd_frame_wr_if frame_wr ();
  hd_desc_wr_if desc_wr ();
  hd_lookup_if lookup ();
  hd_release_if bypass ();

  hd_parse u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .rx_tvalid        (rx_tvalid),
      .rx_tready        (rx_tready),
      .rx_tdata         (rx_tdata),
      .rx_tkeep         (rx_tkeep),
      .rx_tlast         (rx_tlast),
      .rx_tuser         (rx_tuser),
      .frame_wr         (frame_wr),
      .desc_wr          (desc_wr),
      .lookup           (lookup),
      .bypass           (bypass),
      .stat_rx_frame    (stat_rx_frame),
      .stat_rx_bytes    (stat_rx_bytes),
      .stat_bypass_frame(stat_bypass_frame),
      .stat_err_class   (stat_err_class)
  );

  // ---------------------------------------------------------------------------
  // Frame store, lookup and egress models
  // ---------------------------------------------------------------------------

  logic [HANDLE_W-1:0] next_handle = HANDLE_W'(5);
  int                  cycle = 0;
  int                  lookup_phase = 0;

  assign frame_wr.handle = next_handle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (frame_wr.valid && frame_wr.ready && frame_wr.first) begin
      next_handle <= next_handle + HANDLE_W'(37);
    end
    if (!rst_n) begin
      frame_wr.ready <= 1'b0;
      lookup.ready   <= 1'b0;
      bypass.ready   <= 1'b0;
    end else if (FULL_RATE) begin
      frame_wr.ready <= 1'b1;
      lookup.ready   <= 1'b1;
      bypass.ready   <= 1'b1;
    end else begin
      // Bursts of backpressure, and a lookup sink that takes one in two
      lookup_phase   <= (lookup_phase + 1) % 64;
      frame_wr.ready <= $urandom_range(0, 99) < 80;
      lookup.ready   <= (lookup_phase < 40) ? cycle[0] : ($urandom_range(0, 99) < 15);
      bypass.ready   <= $urandom_range(0, 99) < 60;
    end
  end

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------

  bit driving_done = 1'b0;
  int stall_cycles = 0;
  int first_beat_cycle = -1;
  int last_beat_cycle = 0;

  task automatic send_frame(int frame);
    int count;
    count = (frame_len[frame] + 63) / 64;
    for (int index = 0; index < count; index++) begin
      int remaining;
      remaining = frame_len[frame] - 64 * index;
      if (!FULL_RATE) begin
        while ($urandom_range(
            0, 99
        ) < 15) begin
          rx_tvalid <= 1'b0;
          rx_tdata  <= {16{$urandom()}};
          @(posedge clk);
        end
      end
      rx_tvalid <= 1'b1;
      rx_tdata  <= beats[frame_first[frame]+index];
      rx_tkeep  <= (remaining >= 64) ? '1 : KEEP_W'((65'h1 << remaining) - 1);
      rx_tlast  <= index == count - 1;
      rx_tuser  <= (index == 0) ? frame_time[frame] : {$urandom(), $urandom()};
      @(posedge clk);
      while (!rx_tready) begin
        stall_cycles++;
        @(posedge clk);
      end
    end
  endtask

  initial begin
    read_cases();
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int frame = 0; frame < frame_count; frame++) begin
      send_frame(frame);
    end
    rx_tvalid <= 1'b0;
    driving_done = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Frame store monitor
  // ---------------------------------------------------------------------------

  int                  written_frames = 0;
  int                  written_beats = 0;
  logic [HANDLE_W-1:0] frame_handle       [MAX_FRAMES];

  always @(posedge clk) begin
    if (rst_n && frame_wr.valid && frame_wr.ready) begin
      int frame;
      int count;
      int remaining;
      frame = written_frames;
      count = (frame_len[frame] + 63) / 64;
      remaining = frame_len[frame] - 64 * written_beats;
      if (first_beat_cycle < 0) first_beat_cycle = cycle;
      last_beat_cycle = cycle;
      if (frame_wr.first != (written_beats == 0)) fail($sformatf("frame %0d first flag", frame));
      if (frame_wr.last != (written_beats == count - 1)) begin
        fail($sformatf("frame %0d last flag", frame));
      end
      if (frame_wr.bytes != 7'((remaining >= 64) ? 64 : remaining)) begin
        fail($sformatf("frame %0d beat %0d bytes %0d", frame, written_beats, frame_wr.bytes));
      end
      if (frame_wr.data != beats[frame_first[frame]+written_beats]) begin
        fail($sformatf("frame %0d beat %0d data", frame, written_beats));
      end
      if (written_beats == 0) frame_handle[frame] = frame_wr.handle;
      if (written_beats == count - 1) begin
        written_frames++;
        written_beats = 0;
      end else begin
        written_beats++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor, lookup and bypass checks
  // ---------------------------------------------------------------------------

  int descriptors = 0;
  int lookups = 0;
  int releases = 0;
  int lookup_frames[$];
  int bypass_frames[$];
  int desc_cycle[MAX_FRAMES];
  int class_count[ERR_CLASSES];
  int stat_class_count[ERR_CLASSES];
  int stat_frames = 0;
  int stat_bypass = 0;
  longint stat_bytes = 0;
  longint sent_bytes = 0;

  function automatic string field_error(int frame, string name, logic [KEY_W-1:0] got,
                                        logic [KEY_W-1:0] want);
    return $sformatf("frame %0d %s: got %0h expected %0h", frame, name, got, want);
  endfunction

  task automatic check_descriptor(int frame, logic [HANDLE_W-1:0] handle, hd_desc_t desc);
    expect_t want;
    want = expected[frame];
    if (handle != frame_handle[frame])
      fail(field_error(frame, "handle", KEY_W'(handle), KEY_W'(frame_handle[frame])));
    if (desc.err != want.err) fail(field_error(frame, "err", KEY_W'(desc.err), KEY_W'(want.err)));
    if (desc.frame_len != want.frame_len) begin
      fail(field_error(frame, "frame_len", KEY_W'(desc.frame_len), KEY_W'(want.frame_len)));
    end
    if (desc.timestamp != frame_time[frame]) begin
      fail(field_error(frame, "timestamp", KEY_W'(desc.timestamp), KEY_W'(frame_time[frame])));
    end
    if (want.full) begin
      if (desc.is_ipv6 != want.is_ipv6)
        fail(field_error(frame, "is_ipv6", KEY_W'(desc.is_ipv6), KEY_W'(want.is_ipv6)));
      if (desc.is_tcp != want.is_tcp)
        fail(field_error(frame, "is_tcp", KEY_W'(desc.is_tcp), KEY_W'(want.is_tcp)));
      if (desc.dir != want.dir) fail(field_error(frame, "dir", KEY_W'(desc.dir), KEY_W'(want.dir)));
      if (desc.key != want.key) fail(field_error(frame, "key", desc.key, want.key));
      if (desc.flow_id != want.flow_id)
        fail(field_error(frame, "flow_id", KEY_W'(desc.flow_id), KEY_W'(want.flow_id)));
      if (desc.bucket1 != want.bucket1)
        fail(field_error(frame, "bucket1", KEY_W'(desc.bucket1), KEY_W'(want.bucket1)));
      if (desc.bucket2 != want.bucket2)
        fail(field_error(frame, "bucket2", KEY_W'(desc.bucket2), KEY_W'(want.bucket2)));
      if (desc.fp != want.fp) fail(field_error(frame, "fp", KEY_W'(desc.fp), KEY_W'(want.fp)));
      if (desc.ttl != want.ttl) fail(field_error(frame, "ttl", KEY_W'(desc.ttl), KEY_W'(want.ttl)));
      if (desc.payload_offset != want.payload_offset) begin
        fail(field_error(
             frame, "payload_offset", KEY_W'(desc.payload_offset), KEY_W'(want.payload_offset)));
      end
      if (desc.payload_len != want.payload_len) begin
        fail(field_error(frame, "payload_len", KEY_W'(desc.payload_len), KEY_W'(want.payload_len)));
      end
      if (want.is_tcp && (desc.tcp != want.tcp)) begin
        fail(field_error(frame, "tcp", KEY_W'(desc.tcp), KEY_W'(want.tcp)));
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && desc_wr.valid) begin
      if (descriptors >= written_frames) begin
        fail("descriptor before its frame's last beat");
      end else begin
        check_descriptor(descriptors, desc_wr.handle, desc_wr.desc);
        desc_cycle[descriptors] = cycle;
        if (expected[descriptors].err == ERR_NONE && ENABLE) begin
          lookup_frames.push_back(descriptors);
        end else begin
          bypass_frames.push_back(descriptors);
        end
        class_count[expected[descriptors].err]++;
        sent_bytes += longint'(frame_len[descriptors]);
      end
      descriptors++;
    end

    if (rst_n && lookup.valid && lookup.ready) begin
      if (lookup_frames.size() == 0) begin
        fail("unexpected lookup");
      end else begin
        int      frame;
        expect_t want;
        frame = lookup_frames.pop_front();
        want  = expected[frame];
        if (desc_cycle[frame] >= cycle)
          fail($sformatf("frame %0d lookup before descriptor", frame));
        if (lookup.req.kind != TASK_PACKET) fail($sformatf("frame %0d lookup kind", frame));
        if (lookup.req.handle != frame_handle[frame])
          fail($sformatf("frame %0d lookup handle", frame));
        if (lookup.req.key != want.key)
          fail(field_error(frame, "lookup key", lookup.req.key, want.key));
        if ((lookup.req.flow_id != want.flow_id) || (lookup.req.bucket1 != want.bucket1) ||
            (lookup.req.bucket2 != want.bucket2) || (lookup.req.fp != want.fp)) begin
          fail($sformatf("frame %0d lookup hashes", frame));
        end
        if ((lookup.req.is_tcp != want.is_tcp) || (lookup.req.dir != want.dir)) begin
          fail($sformatf("frame %0d lookup is_tcp or dir", frame));
        end
        if (want.is_tcp && ((lookup.req.tcp_flags != want.tcp.flags) ||
                            (lookup.req.seq != want.tcp.seq) || (lookup.req.ack != want.tcp.ack)))
        begin
          fail($sformatf("frame %0d lookup TCP fields", frame));
        end
        if (lookup.req.timestamp != frame_time[frame]) begin
          fail($sformatf("frame %0d lookup timestamp", frame));
        end
        if (lookup.req.slot_valid) fail($sformatf("frame %0d lookup slot_valid", frame));
      end
      lookups++;
    end

    if (rst_n && bypass.valid && bypass.ready) begin
      if (bypass_frames.size() == 0) begin
        fail("unexpected bypass release");
      end else begin
        int          frame;
        hd_verdict_e verdict;
        frame   = bypass_frames.pop_front();
        if (!ENABLE) verdict = DISABLED_DROP ? VERDICT_DROP : VERDICT_FORWARD;
        else verdict = cfg.err_drop[expected[frame].err] ? VERDICT_DROP : VERDICT_FORWARD;
        if (desc_cycle[frame] >= cycle)
          fail($sformatf("frame %0d bypass before descriptor", frame));
        if (bypass.rel.handle != frame_handle[frame]) begin
          fail($sformatf("frame %0d bypass handle", frame));
        end
        if (bypass.rel.verdict != verdict) begin
          fail($sformatf("frame %0d of class %0d bypass verdict %s", frame, expected[frame].err,
                         bypass.rel.verdict.name()));
        end
      end
      releases++;
    end

    if (rst_n && stat_rx_frame) begin
      stat_frames++;
      stat_bytes += longint'(stat_rx_bytes);
    end
    if (rst_n && stat_bypass_frame) stat_bypass++;
    if (rst_n && (stat_err_class != '0)) begin
      if ($countones(stat_err_class) != 1) fail("error class pulse is not one-hot");
      for (int index = 0; index < ERR_CLASSES; index++) begin
        if (stat_err_class[index]) stat_class_count[index]++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------

  initial begin
    int bypassed;
    wait (rst_n);
    while (!(driving_done && (descriptors == frame_count) && (lookup_frames.size() == 0) &&
             (bypass_frames.size() == 0))) begin
      @(posedge clk);
      if (cycle > WATCHDOG_CYCLES) begin
        $display("ERROR watchdog: %0d of %0d descriptors, %0d lookups and %0d releases waiting",
                 descriptors, frame_count, lookup_frames.size(), bypass_frames.size());
        $display("RESULT: FAIL %s watchdog", TEST);
        $finish;
      end
    end
    repeat (50) @(posedge clk);
    if (lookup.valid || bypass.valid || desc_wr.valid) fail("output after the last frame");

    bypassed = ENABLE ? frame_count - class_count[ERR_NONE] : frame_count;
    if (stat_frames != frame_count) fail($sformatf("rx_frame pulses %0d", stat_frames));
    if (stat_bytes != sent_bytes) fail($sformatf("rx_bytes %0d of %0d", stat_bytes, sent_bytes));
    if (stat_bypass != bypassed) fail($sformatf("bypass pulses %0d of %0d", stat_bypass, bypassed));
    for (int index = 1; index < ERR_CLASSES; index++) begin
      if (stat_class_count[index] != class_count[index]) begin
        fail($sformatf(
             "class %0d pulses %0d of %0d", index, stat_class_count[index], class_count[index]));
      end
    end
    if (FULL_RATE && (stall_cycles != 0)) fail($sformatf("%0d ingress stall cycles", stall_cycles));
    if (FULL_RATE && (last_beat_cycle - first_beat_cycle + 1 != beats.size())) begin
      fail($sformatf(
           "%0d beats took %0d cycles", beats.size(), last_beat_cycle - first_beat_cycle + 1));
    end

    $display("%s: %0d frames, %0d beats, %0d lookups, %0d bypass, %0d stall cycles", TEST,
             frame_count, beats.size(), lookups, releases, stall_cycles);
    for (int index = 0; index < ERR_CLASSES; index++) begin
      $display("  class %0d: %0d frames", index, class_count[index]);
    end
    if (errors == 0) begin
      $display("RESULT: PASS %s", TEST);
    end else begin
      $display("RESULT: FAIL %s %0d errors", TEST, errors);
    end
    $finish;
  end

endmodule
