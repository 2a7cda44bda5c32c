// =============================================================================
// egress_tb.sv: egress testbench with release sources and a frame store model
// =============================================================================

// Frames are laid out in a model of the frame store on pages taken from a
// free pool and chained at random. The store answers descriptor reads in one
// cycle and beat reads in order after LATENCY cycles or more. Each frame's
// beats carry its number and beat index in their first word, so the monitor
// finds which frame is on the wire_bytes and checks it against the head of its
// input's queue. Pages return to the pool when the frame is freed, which must
// happen once and only after every beat was read.
module egress_tb
  import hd_pkg::*;
#(
    parameter string TEST       = "egress_random",
    parameter int    FRAMES     = 3000,
    parameter bit    FULL_RATE  = 1'b0,
    parameter int    SHORT_PCT  = 30,
    parameter int    DROP_PCT   = 25,
    parameter int    LATENCY    = 3,
    parameter int    STRIP_PCT  = 0,
    parameter bit    MINIMAL    = 1'b0,
    parameter int    MAX_CYCLES = 400000
);

  localparam int REPORT_LIMIT = 20;
  localparam int INPUTS = 3;

  typedef byte unsigned bytes_t[$];

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  int     errors = 0;
  longint now = 0;

  task automatic fail(string message);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("ERROR %0t: %s", $time, message);
    end
  endtask

  always @(posedge clk) now++;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  hd_release_if release_port[INPUTS] ();
  hd_desc_rd_if desc_rd ();
  hd_frame_rd_if frame_rd ();
  hd_page_free_if page_free ();

  logic                 tx_tvalid;
  logic                 tx_tready;
  logic [   DATA_W-1:0] tx_tdata;
  logic [   KEEP_W-1:0] tx_tkeep;
  logic                 tx_tlast;
  logic [TX_USER_W-1:0] tx_tuser;
  logic                 stat_tx_frame;
  logic [    LEN_W-1:0] stat_tx_bytes;
  logic                 stat_drop_frame;
  logic                 stat_mirror_frame;

  hd_egress u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .rel_bind         (release_port[0]),
      .rel_bypass       (release_port[1]),
      .rel_drop         (release_port[2]),
      .desc_rd          (desc_rd),
      .frame_rd         (frame_rd),
      .page_free        (page_free),
      .tx_tvalid        (tx_tvalid),
      .tx_tready        (tx_tready),
      .tx_tdata         (tx_tdata),
      .tx_tkeep         (tx_tkeep),
      .tx_tlast         (tx_tlast),
      .tx_tuser         (tx_tuser),
      .stat_tx_frame    (stat_tx_frame),
      .stat_tx_bytes    (stat_tx_bytes),
      .stat_drop_frame  (stat_drop_frame),
      .stat_mirror_frame(stat_mirror_frame)
  );

  // ---------------------------------------------------------------------------
  // Frame model
  // ---------------------------------------------------------------------------

  int                         frame_len            [FRAMES];
  int                         frame_beats          [FRAMES];
  int                         frame_source         [FRAMES];
  hd_verdict_e                frame_verdict        [FRAMES];
  logic        [  TIME_W-1:0] frame_time           [FRAMES];
  logic        [HANDLE_W-1:0] frame_handle         [FRAMES];
  int                         frame_read           [FRAMES];
  bit                         frame_freed          [FRAMES];
  bit                         frame_sent           [FRAMES];
  int                         frame_pages          [FRAMES] [$];
  bit                         frame_real           [FRAMES];
  bit                         frame_strip          [FRAMES];
  bit                         frame_tcp            [FRAMES];
  bit                         frame_ipv6           [FRAMES];
  int                         frame_offset         [FRAMES];
  int                         frame_payload        [FRAMES];
  bytes_t                     frame_bytes          [FRAMES];
  bytes_t                     frame_expected       [FRAMES];
  int                         handle_owner         [ PAGES];
  logic        [  PAGE_W-1:0] next_page            [ PAGES];
  int                         pool                 [     $];
  int                         created = 0;
  int                         freed = 0;
  int                         sent = 0;
  int                         expected_sent = 0;
  int                         expected_drops = 0;
  int                         expected_mirrors = 0;
  longint                     expected_bytes = 0;

  function automatic logic [DATA_W-1:0] beat_data(int id, int beat);
    logic [31:0] word;
    word = 32'(id) * 32'h9E37_79B1 ^ 32'(beat) * 32'h85EB_CA6B;
    for (int lane = 0; lane < DATA_W / 32; lane++) begin
      beat_data[32*lane+:32] = word ^ (32'(lane) * 32'h0100_0193);
    end
    beat_data[31:0]  = 32'(id);
    beat_data[63:32] = 32'(beat);
  endfunction

  function automatic int random_len();
    if ($urandom_range(99) < SHORT_PCT) return $urandom_range(BEAT_BYTES, MIN_FRAME_BYTES);
    if ($urandom_range(99) < 50) return $urandom_range(1500, 1);
    return $urandom_range(MAX_FRAME_BYTES, 1);
  endfunction

  // ---------------------------------------------------------------------------
  // TCP frames and their stripped reference
  // ---------------------------------------------------------------------------

  function automatic void put16(ref bytes_t frame, input int value);
    frame.push_back(8'(value >> 8));
    frame.push_back(8'(value));
  endfunction

  function automatic void set16(ref bytes_t frame, input int at, input int value);
    frame[at]   = 8'(value >> 8);
    frame[at+1] = 8'(value);
  endfunction

  // One's complement sum of bytes [first, first + count), as 16-bit words
  function automatic int sum_of(bytes_t frame, int first, int count, int start);
    int total = start;
    for (int index = 0; index < count; index += 2) begin
      total += int'(frame[first+index]) << 8;
      if (index + 1 < count) total += int'(frame[first+index+1]);
    end
    while (total >> 16 != 0) total = (total & 16'hFFFF) + (total >> 16);
    return total;
  endfunction

  // Header checksums computed afresh for the given TCP length
  function automatic void fill_checksums(ref bytes_t frame, input bit ipv6, input int l3,
                                         input int tcp, input int tcp_len);
    int total;
    set16(frame, tcp + 16, 0);
    if (ipv6) begin
      total = sum_of(frame, l3 + 8, 32, tcp_len + 6);
    end else begin
      set16(frame, l3 + 10, 0);
      set16(frame, l3 + 10, ~sum_of(frame, l3, 4 * (frame[l3] & 8'h0F), 0));
      total = sum_of(frame, l3 + 12, 8, tcp_len + 6);
    end
    set16(frame, tcp + 16, ~sum_of(frame, tcp, tcp_len, total));
  endfunction

  function automatic int random_payload();
    int pick = $urandom_range(99);
    if (pick < 30) return $urandom_range(40);
    if (pick < 80) return $urandom_range(1460);
    return $urandom_range(9000);
  endfunction

  // Ethernet with 0 to 2 tags, IPv4 with options or IPv6 with 0 to 2
  // extension headers, TCP with options, some of them SYN or SYN-ACK. Bytes
  // 0 to 3 hold the frame number.
  function automatic void build_tcp(int id);
    bytes_t frame;
    bit ipv6 = 1'($urandom());
    int tags = MINIMAL ? 0 : $urandom_range(2);
    int extensions = (ipv6 && !MINIMAL) ? $urandom_range(2) : 0;
    int ihl = (MINIMAL || $urandom_range(9) < 6) ? 5 : $urandom_range(15, 6);
    int data_offset = (MINIMAL || $urandom_range(9) < 4) ? 5 : $urandom_range(15, 6);
    int payload = MINIMAL ? $urandom_range(10, 1) : random_payload();
    int l3;
    int tcp;
    int ext_start;
    for (int index = 0; index < 4; index++) frame.push_back(8'(id >> (8 * index)));
    put16(frame, 16'h0200);
    for (int index = 0; index < 6; index++) frame.push_back(8'($urandom()));
    for (int tag = 0; tag < tags; tag++) begin
      put16(frame, (tags == 2 && tag == 0) ? 16'h88A8 : 16'h8100);
      put16(frame, $urandom_range(16'hFFFF));
    end
    put16(frame, ipv6 ? 16'h86DD : 16'h0800);
    l3 = frame.size();
    if (ipv6) begin
      put16(frame, 16'h6000);
      put16(frame, $urandom_range(16'hFFFF));
      put16(frame, 0);
      frame.push_back(extensions == 0 ? 8'd6 : ($urandom_range(1) ? 8'd0 : 8'd60));
      frame.push_back(8'd64);
      for (int index = 0; index < 32; index++) frame.push_back(8'($urandom()));
      for (int extension = 0; extension < extensions; extension++) begin
        int blocks = $urandom_range(3);
        ext_start = frame.size();
        frame.push_back(extension + 1 == extensions ? 8'd6 : 8'd60);
        frame.push_back(8'(blocks));
        for (int index = 2; index < 8 * (blocks + 1); index++) frame.push_back(8'h00);
      end
    end else begin
      frame.push_back(8'(8'h40 | ihl));
      frame.push_back(8'h00);
      put16(frame, 0);
      put16(frame, $urandom_range(16'hFFFF));
      put16(frame, 16'h4000);
      frame.push_back(8'd64);
      frame.push_back(8'd6);
      put16(frame, 0);
      for (int index = 0; index < 8; index++) frame.push_back(8'($urandom()));
      for (int index = 20; index < 4 * ihl; index++) frame.push_back(8'h01);
    end
    tcp = frame.size();
    put16(frame, $urandom_range(16'hFFFF));
    put16(frame, $urandom_range(16'hFFFF));
    for (int index = 0; index < 8; index++) frame.push_back(8'($urandom()));
    frame.push_back(8'(data_offset << 4));
    // SYN and SYN-ACK frames carry payload too when the engine removes it
    case ($urandom_range(
        7
    ))
      0:       frame.push_back(8'h02);
      1:       frame.push_back(8'h12);
      default: frame.push_back(8'h18);
    endcase
    put16(frame, $urandom_range(16'hFFFF));
    put16(frame, 0);
    put16(frame, 0);
    if (data_offset >= 8) begin
      frame.push_back(8'd8);
      frame.push_back(8'd10);
      for (int index = 0; index < 8; index++) frame.push_back(8'($urandom()));
    end
    while (frame.size() < tcp + 4 * data_offset) frame.push_back(8'h01);
    for (int index = 0; index < payload; index++) frame.push_back(8'($urandom()));
    if (ipv6) set16(frame, l3 + 4, frame.size() - l3 - 40);
    else set16(frame, l3 + 2, frame.size() - l3);
    fill_checksums(frame, ipv6, l3, tcp, frame.size() - tcp);
    while (frame.size() < MIN_FRAME_BYTES) frame.push_back(8'h00);
    frame_bytes[id] = frame;
    frame_ipv6[id] = ipv6;
    frame_offset[id] = tcp + 4 * data_offset;
    frame_payload[id] = payload;

    // Reference: the header alone, lengths cut by the payload, checksums afresh
    frame.delete();
    for (int index = 0; index < frame_offset[id]; index++) frame.push_back(frame_bytes[id][index]);
    if (ipv6) set16(frame, l3 + 4, frame.size() - l3 - 40);
    else set16(frame, l3 + 2, frame.size() - l3);
    fill_checksums(frame, ipv6, l3, tcp, frame.size() - tcp);
    while (frame.size() < MIN_FRAME_BYTES) frame.push_back(8'h00);
    frame_expected[id] = frame;
  endfunction

  function automatic logic [DATA_W-1:0] store_beat(int id, int beat);
    logic [DATA_W-1:0] data = '0;
    if (!frame_real[id]) return beat_data(id, beat);
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      if (BEAT_BYTES * beat + lane < frame_bytes[id].size()) begin
        data[8*lane+:8] = frame_bytes[id][BEAT_BYTES*beat+lane];
      end
    end
    return data;
  endfunction

  // Length on the wire_bytes, and the bytes when they are known
  function automatic int sent_len(int id);
    if (frame_real[id] && frame_strip[id] && frame_tcp[id]) return frame_expected[id].size();
    return frame_len[id];
  endfunction

  // A frame is made when its pages are free; its pages are shuffled
  function automatic bit create_frame(int source);
    int id;
    int pages;
    id = created;
    frame_real[id] = 1'b0;
    frame_strip[id] = 1'b0;
    frame_tcp[id] = 1'($urandom());
    frame_ipv6[id] = 1'($urandom());
    frame_offset[id] = $urandom_range(255);
    frame_payload[id] = $urandom_range(LEN_W'('1));
    frame_len[id] = random_len();
    if ($urandom_range(99) < STRIP_PCT) begin
      frame_strip[id] = MINIMAL || $urandom_range(99) < 85;
      if (MINIMAL || $urandom_range(99) < 90) begin
        frame_real[id] = 1'b1;
        frame_tcp[id]  = 1'b1;
        build_tcp(id);
        frame_len[id] = frame_bytes[id].size();
      end else begin
        frame_tcp[id] = 1'b0;
      end
    end
    frame_beats[id] = (frame_len[id] + BEAT_BYTES - 1) / BEAT_BYTES;
    pages = (frame_beats[id] + BEATS_PER_PAGE - 1) / BEATS_PER_PAGE;
    if (pool.size() < pages) return 1'b0;
    pool.shuffle();
    for (int page = 0; page < pages; page++) frame_pages[id].push_back(pool.pop_front());
    for (int page = 0; page + 1 < pages; page++) begin
      next_page[frame_pages[id][page]] = PAGE_W'(frame_pages[id][page+1]);
    end
    frame_handle[id] = HANDLE_W'(frame_pages[id][0]);
    handle_owner[frame_pages[id][0]] = id;
    frame_source[id] = source;
    frame_time[id] = {$urandom(), $urandom()};
    frame_read[id] = 0;
    frame_freed[id] = 1'b0;
    frame_sent[id] = 1'b0;
    case ($urandom_range(
        99
    ) < DROP_PCT ? 2 : $urandom_range(
        1
    ))
      0: frame_verdict[id] = VERDICT_FORWARD;
      1: frame_verdict[id] = VERDICT_MIRROR;
      default: frame_verdict[id] = VERDICT_DROP;
    endcase
    if (frame_verdict[id] == VERDICT_DROP) begin
      expected_drops++;
    end else begin
      expected_sent++;
      expected_bytes += sent_len(id);
      if (frame_verdict[id] == VERDICT_MIRROR) expected_mirrors++;
    end
    created++;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Release sources
  // ---------------------------------------------------------------------------

  int                       source_queue  [INPUTS] [$];
  int                       source_current[INPUTS];
  bit                       source_busy   [INPUTS];
  logic        [INPUTS-1:0] rel_valid;
  logic        [INPUTS-1:0] rel_ready;
  hd_release_t [INPUTS-1:0] rel_data;

  for (genvar source = 0; source < INPUTS; source++) begin : g_source
    assign release_port[source].valid = rel_valid[source];
    assign release_port[source].rel = rel_data[source];
    assign rel_ready[source] = release_port[source].ready;
  end

  initial rel_valid = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rel_valid <= '0;
      for (int source = 0; source < INPUTS; source++) source_busy[source] = 1'b0;
    end else begin
      for (int source = 0; source < INPUTS; source++) begin
        if (rel_valid[source] && rel_ready[source]) begin
          source_queue[source].push_back(source_current[source]);
          source_busy[source] = 1'b0;
        end
        if (!source_busy[source] && created < FRAMES && (FULL_RATE || $urandom_range(
                99
            ) < 60)) begin
          if (create_frame(source)) begin
            source_current[source] = created - 1;
            source_busy[source] = 1'b1;
          end
        end
        if (source_busy[source] && (FULL_RATE || rel_valid[source] || $urandom_range(
                99
            ) < 70)) begin
          rel_valid[source] <= 1'b1;
          rel_data[source] <= '{
              handle: frame_handle[source_current[source]],
              verdict: frame_verdict[source_current[source]],
              strip: frame_strip[source_current[source]]
          };
        end else begin
          rel_valid[source] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frame store model
  // ---------------------------------------------------------------------------

  typedef struct {
    longint            due;
    int                id;
    int                beat;
    logic [PAGE_W-1:0] page;
  } read_t;

  read_t reads[$];
  longint last_due = 0;

  initial begin
    desc_rd.req_ready = 1'b0;
    desc_rd.rsp_valid = 1'b0;
    frame_rd.req_ready = 1'b0;
    frame_rd.rsp_valid = 1'b0;
    page_free.ready = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_rd.req_ready  <= 1'b0;
      desc_rd.rsp_valid  <= 1'b0;
      frame_rd.req_ready <= 1'b0;
      frame_rd.rsp_valid <= 1'b0;
      page_free.ready    <= 1'b0;
      reads.delete();
    end else begin
      // Descriptors, one cycle after the request
      desc_rd.rsp_valid <= desc_rd.req_valid && desc_rd.req_ready;
      if (desc_rd.req_valid && desc_rd.req_ready) begin
        int id;
        hd_desc_t desc;
        id = handle_owner[desc_rd.req_handle];
        for (int word = 0; word < ($bits(hd_desc_t) + 31) / 32; word++) begin
          desc[32*word+:32] = $urandom();
        end
        desc.frame_len = LEN_W'(frame_len[id]);
        desc.timestamp = frame_time[id];
        desc.is_tcp = frame_tcp[id];
        desc.is_ipv6 = frame_ipv6[id];
        desc.payload_offset = 8'(frame_offset[id]);
        desc.payload_len = LEN_W'(frame_payload[id]);
        desc_rd.rsp_handle <= desc_rd.req_handle;
        desc_rd.rsp_desc   <= desc;
      end
      desc_rd.req_ready <= FULL_RATE || $urandom_range(99) < 80;

      // Beats, in order, LATENCY cycles after the request or later
      if (frame_rd.req_valid && frame_rd.req_ready) begin
        read_t request;
        int id;
        id = -1;
        for (int candidate = 0; candidate < created; candidate++) begin
          if (!frame_freed[candidate] && frame_pages[candidate].size() > 0) begin
            for (int page = 0; page < frame_pages[candidate].size(); page++) begin
              if (frame_pages[candidate][page] == int'(frame_rd.req_page)) begin
                id = candidate;
                request.beat = page * BEATS_PER_PAGE + int'(frame_rd.req_beat);
              end
            end
          end
        end
        if (id < 0) begin
          fail($sformatf("read of page %0d, which holds no frame", frame_rd.req_page));
        end else begin
          if (request.beat >= frame_beats[id]) fail($sformatf("read past frame %0d", id));
          request.id   = id;
          request.page = frame_rd.req_page;
          request.due  = now + LATENCY - 1 + (FULL_RATE ? 0 : $urandom_range(3));
          if (request.due <= last_due) request.due = last_due + 1;
          last_due = request.due;
          reads.push_back(request);
        end
      end
      if (reads.size() != 0 && reads[0].due <= now) begin
        read_t answer;
        answer = reads.pop_front();
        frame_rd.rsp_valid     <= 1'b1;
        frame_rd.rsp_data      <= store_beat(answer.id, answer.beat);
        frame_rd.rsp_next_page <= next_page[answer.page];
        frame_read[answer.id]++;
      end else begin
        frame_rd.rsp_valid <= 1'b0;
      end
      frame_rd.req_ready <= FULL_RATE || $urandom_range(99) < 85;

      // Frees
      if (page_free.valid && page_free.ready) begin
        int id;
        id = handle_owner[page_free.handle];
        if (frame_freed[id]) begin
          fail($sformatf("frame %0d freed twice", id));
        end else if (frame_verdict[id] != VERDICT_DROP && frame_read[id] != frame_beats[id]) begin
          fail($sformatf(
               "frame %0d freed after %0d of %0d beats", id, frame_read[id], frame_beats[id]));
        end else if (frame_verdict[id] == VERDICT_DROP && frame_read[id] != 0) begin
          fail($sformatf("dropped frame %0d was read", id));
        end
        frame_freed[id] = 1'b1;
        freed++;
        while (frame_pages[id].size() != 0) pool.push_back(frame_pages[id].pop_front());
      end
      page_free.ready <= FULL_RATE || $urandom_range(99) < 70;
    end
  end

  // ---------------------------------------------------------------------------
  // Transmit monitor
  // ---------------------------------------------------------------------------

  int     tx_id = -1;
  int     tx_beat = 0;
  bytes_t wire_bytes;
  bytes_t pairs            [$];
  int     stripped = 0;
  int     stat_frames = 0;
  int     stat_drops = 0;
  int     stat_mirrors = 0;
  longint stat_bytes = 0;
  longint tx_beats = 0;

  initial tx_tready = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_tready <= 1'b0;
    end else begin
      tx_tready <= FULL_RATE || $urandom_range(99) < 75;
      if (stat_tx_frame) begin
        stat_frames++;
        stat_bytes += stat_tx_bytes;
      end
      if (stat_drop_frame) stat_drops++;
      if (stat_mirror_frame) stat_mirrors++;
      if (tx_tvalid && tx_tready) begin
        tx_beats++;
        if (tx_id < 0) begin
          int id;
          int source;
          id = int'(tx_tdata[31:0]);
          if (id >= created) begin
            fail($sformatf("unknown frame %0d on the wire_bytes", id));
            id = 0;
          end
          source = frame_source[id];
          while (source_queue[source].size() != 0 &&
                 frame_verdict[source_queue[source][0]] == VERDICT_DROP) begin
            void'(source_queue[source].pop_front());
          end
          if (source_queue[source].size() == 0 || source_queue[source][0] != id) begin
            fail($sformatf("frame %0d sent out of its input's order", id));
          end else begin
            void'(source_queue[source].pop_front());
          end
          if (frame_verdict[id] == VERDICT_DROP) fail($sformatf("dropped frame %0d sent", id));
          if (frame_sent[id]) fail($sformatf("frame %0d sent twice", id));
          frame_sent[id] = 1'b1;
          tx_id = id;
          tx_beat = 0;
        end
        begin
          int id;
          bit last;
          int bytes;
          logic [KEEP_W-1:0] keep;
          id = tx_id;
          last = tx_beat == (sent_len(id) + BEAT_BYTES - 1) / BEAT_BYTES - 1;
          bytes = last ? sent_len(id) - tx_beat * BEAT_BYTES : BEAT_BYTES;
          for (int lane = 0; lane < KEEP_W; lane++) keep[lane] = lane < bytes;
          if (!frame_real[id] && tx_tdata !== beat_data(id, tx_beat)) begin
            fail($sformatf("frame %0d beat %0d data", id, tx_beat));
          end
          if (tx_beat == 0) wire_bytes.delete();
          for (int lane = 0; lane < KEEP_W; lane++) begin
            if (tx_tkeep[lane]) wire_bytes.push_back(tx_tdata[8*lane+:8]);
          end
          if (tx_tlast && frame_real[id]) begin
            bytes_t expected;
            expected = frame_strip[id] ? frame_expected[id] : frame_bytes[id];
            if (wire_bytes != expected) begin
              int first;
              first = 0;
              while (first < wire_bytes.size() && first < expected.size() &&
                     wire_bytes[first] == expected[first]) begin
                first++;
              end
              fail($sformatf(
                   "frame %0d (%s, strip %b, payload at %0d, %0d bytes) differs from byte %0d",
                   id,
                   frame_ipv6[id] ? "IPv6" : "IPv4",
                   frame_strip[id],
                   frame_offset[id],
                   frame_payload[id],
                   first
                   ));
            end
            if (frame_strip[id]) begin
              stripped++;
              if (frame_payload[id] > 0) begin
                pairs.push_back(frame_bytes[id]);
                pairs.push_back(wire_bytes);
              end
            end
          end
          if (tx_tkeep !== keep || tx_tlast !== last) begin
            fail($sformatf("frame %0d beat %0d keep %h last %b", id, tx_beat, tx_tkeep, tx_tlast));
          end
          if (tx_tuser !== {frame_verdict[id] == VERDICT_MIRROR, frame_time[id]}) begin
            fail($sformatf("frame %0d beat %0d user %h", id, tx_beat, tx_tuser));
          end
          tx_beat++;
          if (tx_tlast) begin
            tx_id = -1;
            sent++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Capture check
  // ---------------------------------------------------------------------------

  function automatic void put32(int fd, int value);
    $fwrite(fd, "%c%c%c%c", 8'(value), 8'(value >> 8), 8'(value >> 16), 8'(value >> 24));
  endfunction

  // Pairs of ingress frame and wire_bytes frame in a classic pcap, read by the
  // capture script with Scapy. A missing interpreter or module fails the test.
  task automatic check_capture(string path);
    int    fd;
    string result;
    string line;
    bit    passed = 1'b0;
    void'($system("mkdir -p build/capture"));
    fd = $fopen(path, "wb");
    if (fd == 0) begin
      fail({"cannot write ", path});
      return;
    end
    put32(fd, 32'hA1B2_C3D4);
    put32(fd, 32'h0004_0002);
    put32(fd, 0);
    put32(fd, 0);
    put32(fd, 65535);
    put32(fd, 1);
    foreach (pairs[index]) begin
      put32(fd, index);
      put32(fd, 0);
      put32(fd, pairs[index].size());
      put32(fd, pairs[index].size());
      foreach (pairs[index][position]) $fwrite(fd, "%c", pairs[index][position]);
    end
    $fclose(fd);
    result = {path, ".txt"};
    void'($system({"python3 dv/tests/check_capture.py ", path, " > ", result, " 2>&1"}));
    fd = $fopen(result, "r");
    if (fd == 0) begin
      fail({"no output from the capture check in ", result});
      return;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      $write("SCAPY %s", line);
      if (line == $sformatf("PASS %0d pairs\n", pairs.size() / 2)) passed = 1'b1;
    end
    $fclose(fd);
    if (!passed) fail("the capture check did not pass");
  endtask

  // ---------------------------------------------------------------------------
  // Scenario
  // ---------------------------------------------------------------------------

  longint window_beats = 0;
  int     window_frames = 0;
  longint window_cycles = 0;

  initial begin
    for (int page = 0; page < PAGES; page++) pool.push_back(page);
    fork
      begin
        repeat (MAX_CYCLES) @(posedge clk);
        $display("ERROR watchdog: %0d frames made, %0d sent, %0d freed", created, sent, freed);
        $display("RESULT: FAIL %s watchdog", TEST);
        $finish;
      end
    join_none

    repeat (8) @(posedge clk);
    rst_n = 1'b1;

    if (FULL_RATE) begin
      longint start_beats;
      longint start_cycle;
      int     start_sent;
      repeat (200) @(posedge clk);
      start_beats = tx_beats;
      start_sent  = sent;
      start_cycle = now;
      wait (created == FRAMES);
      window_beats  = tx_beats - start_beats;
      window_cycles = now - start_cycle;
      window_frames = sent - start_sent;
      $display("RATE %0d beats in %0d cycles, %0.4f beats per cycle", window_beats, window_cycles,
               real'(window_beats) / real'(window_cycles));
      if (STRIP_PCT == 0 && window_beats != window_cycles) begin
        fail("egress below one beat per cycle");
      end
      // Stripped frames must leave at the packet rate of 64 B frames, one
      // every 2.86 cycles at 148.8 Mpps and 425 MHz
      if (STRIP_PCT != 0) begin
        $display("RATE %0d frames in %0d cycles, %0.4f frames per cycle, target 0.35",
                 window_frames, window_cycles, real'(window_frames) / real'(window_cycles));
      end
      if (STRIP_PCT != 0 && real'(window_frames) / real'(window_cycles) < 0.35) begin
        fail("stripped frames below 148.8 Mpps");
      end
    end

    wait (created == FRAMES && freed == FRAMES && sent == expected_sent);
    repeat (20) @(posedge clk);
    $display("FRAMES %0d made, %0d sent, %0d dropped, %0d mirrored", created, sent, stat_drops,
             stat_mirrors);
    if (stat_frames != expected_sent || stat_bytes != expected_bytes) begin
      fail($sformatf(
           "tx counters %0d frames %0d bytes, expected %0d and %0d",
           stat_frames,
           stat_bytes,
           expected_sent,
           expected_bytes
           ));
    end
    if (stat_drops != expected_drops) fail($sformatf("%0d drops counted", stat_drops));
    if (STRIP_PCT > 0) begin
      $display("STRIPPED %0d frames, %0d with payload checked by Scapy", stripped,
               pairs.size() / 2);
      if (stripped == 0) fail("no frame was stripped");
      else check_capture($sformatf("build/capture/%s.pcap", TEST));
    end
    if (stat_mirrors != expected_mirrors) fail($sformatf("%0d mirrors counted", stat_mirrors));
    for (int source = 0; source < INPUTS; source++) begin
      foreach (source_queue[source][index]) begin
        if (frame_verdict[source_queue[source][index]] != VERDICT_DROP) begin
          fail($sformatf("frame %0d never sent", source_queue[source][index]));
        end
      end
    end

    if (errors == 0) begin
      $display("RESULT: PASS %s", TEST);
    end else begin
      $display("RESULT: FAIL %s %0d errors", TEST, errors);
    end
    $finish;
  end

endmodule
