// =============================================================================
// pbuf_tb.sv: frame store testbench with ingress, egress and engine models
// =============================================================================

// The ingress model writes frames whose beat contents are a function of frame
// number and beat, so every response is checked without a copy. The egress
// model keeps up to four frames open and reads them in release order, one
// request per cycle, following the chain from its own responses. Each engine
// model reads the frames given to it at one beat per 32 cycles, the rate of
// two lanes at one byte per cycle. A frame is freed once both are done with
// it, on a random free port. The read-back model reserves pages, writes frames
// as the segment store does, reads each one back through the store's own read
// port and then releases it like an ingress frame.
module pbuf_tb
  import hd_pkg::*;
#(
    parameter string TEST        = "pbuf_traffic",
    parameter int    MODE        = 0,
    parameter int    FRAMES      = 3000,
    parameter int    STALL_PCT   = 20,
    parameter int    RELEASE_GAP = 0,
    parameter int    BACK_FRAMES = 0,
    parameter int    EDGE_PCT    = 0,
    parameter int    MAX_CYCLES  = 400000
);

  localparam int MODE_TRAFFIC = 0;
  localparam int MODE_RATE = 1;
  localparam int MODE_EXHAUST = 2;
  localparam int MODE_DESC = 3;
  localparam int MODE_LINE = 4;
  localparam int MODE_RESERVE = 5;

  localparam int OPEN_FRAMES = 4;
  localparam int ENGINE_PERIOD = BEAT_BYTES / LANES;
  localparam int REPORT_LIMIT = 20;
  localparam int MAX_IDS = 65536;
  localparam int RATE_WARMUP = 3000;
  localparam int RATE_WINDOW = 20000;
  localparam int BACK_BASE = 40000;
  localparam int BACK_AHEAD = 4;
  // Bytes of a 100 Gb/s stream per cycle at 425 MHz
  localparam real LINE_BYTES_PER_CYCLE = 100.0e9 / 8.0 / 425.0e6;
  localparam int WIRE_OVERHEAD = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  int errors = 0;
  longint cycle = 0;

  task automatic fail(string message);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("ERROR %0t: %s", $time, message);
    end
  endtask

  always @(posedge clk) cycle++;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  hd_frame_wr_if frame_wr ();
  hd_desc_wr_if desc_wr ();
  hd_desc_rd_if desc_egress ();
  hd_desc_rd_if desc_engine[ENGINES] ();
  hd_frame_rd_if frame_egress ();
  hd_frame_rd_if frame_engine[ENGINES] ();
  hd_page_free_if page_free[2] ();
  hd_seg_pbuf_if seg_wr ();
  hd_frame_rd_if frame_seg ();
  hd_frame_rd_if frame_ret ();

  logic [PAGE_W:0] pages_in_use;
  logic [PAGE_W:0] pages_free;
  logic [PAGE_W:0] pages_peak;

  hd_pbuf u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_wr       (frame_wr),
      .desc_wr        (desc_wr),
      .desc_rd_egress (desc_egress),
      .desc_rd_engine (desc_engine),
      .frame_rd_egress(frame_egress),
      .frame_rd_engine(frame_engine),
      .page_free      (page_free),
      .seg_wr         (seg_wr),
      .frame_rd_seg   (frame_seg),
      .frame_rd_ret   (frame_ret),
      .pages_in_use   (pages_in_use),
      .pages_free     (pages_free),
      .pages_peak     (pages_peak)
  );

  // ---------------------------------------------------------------------------
  // Frame model
  // ---------------------------------------------------------------------------

  int                    frame_beats         [MAX_IDS];
  int                    engine_beats        [MAX_IDS];
  int                    last_bytes          [MAX_IDS];
  logic   [HANDLE_W-1:0] frame_handle        [MAX_IDS];
  bit                    egress_done         [MAX_IDS];
  bit                    engine_done         [MAX_IDS];
  int                    released            [      $];
  longint                released_at         [      $];
  int                    frames_written = 0;
  int                    frames_freed = 0;
  bit                    ingress_hold = 1'b0;
  bit                    egress_hold = 1'b0;
  bit                    free_hold = 1'b0;

  function automatic logic [DATA_W-1:0] beat_data(int id, int beat);
    logic [31:0] word;
    word = 32'(id) * 32'h9E37_79B1 ^ 32'(beat) * 32'h85EB_CA6B ^ 32'h5A5A_0F0F;
    for (int lane = 0; lane < DATA_W / 32; lane++) begin
      beat_data[32*lane+:32] = word ^ (32'(lane) * 32'h0100_0193);
    end
  endfunction

  // A frame of 4k + 1 beats ends on the first beat of a page, which makes two
  // chain entries in one cycle
  function automatic int random_beats();
    int pick = $urandom_range(99);
    if ($urandom_range(99) < EDGE_PCT) return BEATS_PER_PAGE * $urandom_range(4, 1) + 1;
    if (pick < 30) return 1;
    if (pick < 60) return $urandom_range(8, 2);
    if (pick < 92) return $urandom_range(24, 9);
    return $urandom_range((MAX_FRAME_BYTES + BEAT_BYTES - 1) / BEAT_BYTES, 25);
  endfunction

  // ---------------------------------------------------------------------------
  // Ingress model
  // ---------------------------------------------------------------------------

  int write_id = 0;
  int write_beat = 0;
  bit write_active = 1'b0;
  longint ingress_refused = 0;
  longint ingress_beats = 0;
  real line_start = 0.0;
  int ingress_desc[$];

  function automatic bit full_rate();
    return MODE == MODE_RATE || MODE == MODE_LINE;
  endfunction

  initial begin
    frame_wr.valid = 1'b0;
    frame_wr.first = 1'b0;
    frame_wr.last  = 1'b0;
    frame_wr.bytes = '0;
    frame_wr.data  = '0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_wr.valid <= 1'b0;
      write_active = 1'b0;
    end else begin
      if (frame_wr.valid && !frame_wr.ready) ingress_refused++;
      if (frame_wr.valid && frame_wr.ready) begin
        ingress_beats++;
        if (write_beat == 0) frame_handle[write_id] = frame_wr.handle;
        write_beat++;
        if (write_beat == frame_beats[write_id]) begin
          if (BACK_FRAMES != 0) ingress_desc.push_back(write_id);
          released.push_back(write_id);
          released_at.push_back(cycle + RELEASE_GAP);
          frames_written++;
          write_id++;
          write_beat   = 0;
          write_active = 1'b0;
        end
      end
      if (!frame_wr.valid || frame_wr.ready) begin
        // On the line, a frame starts no earlier than the wire time of the
        // frame before it
        if (!write_active && write_id < FRAMES && !ingress_hold &&
            (MODE != MODE_LINE || real'(cycle) >= line_start)) begin
          frame_beats[write_id] = random_beats();
          last_bytes[write_id] = $urandom_range(BEAT_BYTES, 1);
          line_start = real'(cycle) + real'(BEAT_BYTES * (frame_beats[write_id] - 1) +
                                            last_bytes[write_id] + WIRE_OVERHEAD) /
              LINE_BYTES_PER_CYCLE;
          engine_beats[write_id] = full_rate() ? (frame_beats[write_id] * 13 + 19) / 20 :
              $urandom_range(frame_beats[write_id], 1);
          egress_done[write_id] = 1'b0;
          engine_done[write_id] = 1'b0;
          write_active = 1'b1;
        end
        if (write_active && (full_rate() || $urandom_range(99) >= STALL_PCT)) begin
          frame_wr.valid <= 1'b1;
          frame_wr.data <= beat_data(write_id, write_beat);
          frame_wr.first <= write_beat == 0;
          frame_wr.last <= write_beat == frame_beats[write_id] - 1;
          frame_wr.bytes <= (write_beat == frame_beats[write_id] - 1) ?
              7'(last_bytes[write_id]) : 7'(BEAT_BYTES);
        end else begin
          frame_wr.valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Egress model
  // ---------------------------------------------------------------------------

  typedef struct {
    int id;
    int beat;
    int slot;
    bit link;
  } read_t;

  int                  open_id            [OPEN_FRAMES];
  int                  open_beat          [OPEN_FRAMES];
  bit                  open_busy          [OPEN_FRAMES];
  bit                  open_known         [OPEN_FRAMES];
  logic   [PAGE_W-1:0] open_page          [OPEN_FRAMES];
  logic   [PAGE_W-1:0] open_link          [OPEN_FRAMES];
  int                  open_next = 0;
  read_t               egress_expect      [          $];
  int                  egress_order       [          $];
  longint              egress_refused = 0;
  longint              egress_beats = 0;
  longint              egress_idle = 0;

  initial frame_egress.req_valid = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_egress.req_valid <= 1'b0;
      for (int slot = 0; slot < OPEN_FRAMES; slot++) open_busy[slot] = 1'b0;
      egress_expect.delete();
    end else begin
      // Responses
      if (frame_egress.rsp_valid) begin
        read_t expect_read;
        if (egress_expect.size() == 0) begin
          fail("egress response without request");
        end else begin
          expect_read = egress_expect.pop_front();
          if (frame_egress.rsp_data !== beat_data(expect_read.id, expect_read.beat)) begin
            fail($sformatf(
                 "egress data of frame %0d beat %0d: %h, expected %h",
                 expect_read.id,
                 expect_read.beat,
                 frame_egress.rsp_data[31:0],
                 beat_data(
                     expect_read.id, expect_read.beat
                 ) & 32'hFFFF_FFFF
                 ));
          end
          if (expect_read.link) begin
            open_link[expect_read.slot]  = frame_egress.rsp_next_page;
            open_known[expect_read.slot] = 1'b1;
          end
          if (expect_read.beat == frame_beats[expect_read.id] - 1) begin
            egress_done[expect_read.id] = 1'b1;
          end
        end
      end

      // Requests
      if (frame_egress.req_valid && !frame_egress.req_ready) egress_refused++;
      if (frame_egress.req_valid && frame_egress.req_ready) egress_beats++;
      if (!frame_egress.req_valid || frame_egress.req_ready) begin
        int chosen;
        chosen = -1;
        for (int slot = 0; slot < OPEN_FRAMES; slot++) begin
          if (!open_busy[slot] && released.size() != 0 && !egress_hold &&
              released_at[0] <= cycle) begin
            void'(released_at.pop_front());
            open_id[slot]    = released.pop_front();
            open_beat[slot]  = 0;
            open_page[slot]  = frame_handle[open_id[slot]];
            open_known[slot] = 1'b0;
            open_busy[slot]  = 1'b1;
            egress_order.push_back(open_id[slot]);
          end
        end
        for (int step = 0; step < OPEN_FRAMES; step++) begin
          int slot;
          slot = (open_next + step) % OPEN_FRAMES;
          if (chosen < 0 && open_busy[slot] &&
              (open_beat[slot] % BEATS_PER_PAGE != 0 || open_beat[slot] == 0 || open_known[slot]))
            chosen = slot;
        end
        if (chosen >= 0 && (full_rate() || $urandom_range(99) >= STALL_PCT)) begin
          int id;
          int beat;
          id   = open_id[chosen];
          beat = open_beat[chosen];
          if (beat % BEATS_PER_PAGE == 0 && beat != 0) begin
            open_page[chosen]  = open_link[chosen];
            open_known[chosen] = 1'b0;
          end
          frame_egress.req_valid <= 1'b1;
          frame_egress.req_page  <= open_page[chosen];
          frame_egress.req_beat  <= BEAT_W'(beat % BEATS_PER_PAGE);
          egress_expect.push_back(
              '{id: id, beat: beat, slot: chosen,
              link: beat % BEATS_PER_PAGE == 0 && beat + BEATS_PER_PAGE < frame_beats[id]});
          open_beat[chosen]++;
          if (open_beat[chosen] == frame_beats[id]) begin
            open_busy[chosen] = 1'b0;
          end
          open_next = (chosen + 1) % OPEN_FRAMES;
        end else begin
          frame_egress.req_valid <= 1'b0;
          if (chosen < 0) egress_idle++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Engine models
  // ---------------------------------------------------------------------------

  // The retained store reads whole frames like one more engine
  localparam int FRAME_READERS = ENGINES + 1;

  int                                     engine_queue          [FRAME_READERS] [$];
  int                                     engine_id             [FRAME_READERS];
  int                                     engine_beat           [FRAME_READERS];
  bit                                     engine_busy           [FRAME_READERS];
  bit                                     engine_wait           [FRAME_READERS];
  int                                     engine_token          [FRAME_READERS];
  logic   [       PAGE_W-1:0]             engine_page           [FRAME_READERS];
  logic   [FRAME_READERS-1:0]             engine_req_valid;
  logic   [FRAME_READERS-1:0]             engine_req_ready;
  logic   [FRAME_READERS-1:0]             engine_rsp_valid;
  logic   [FRAME_READERS-1:0][PAGE_W-1:0] engine_req_page;
  logic   [FRAME_READERS-1:0][BEAT_W-1:0] engine_req_beat;
  logic   [FRAME_READERS-1:0][DATA_W-1:0] engine_rsp_data;
  logic   [FRAME_READERS-1:0][PAGE_W-1:0] engine_rsp_next;
  longint                                 engine_beats_read = 0;
  longint                                 engine_waits = 0;
  int                                     engine_assign = 0;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    assign frame_engine[engine].req_valid = engine_req_valid[engine];
    assign frame_engine[engine].req_page = engine_req_page[engine];
    assign frame_engine[engine].req_beat = engine_req_beat[engine];
    assign engine_req_ready[engine] = frame_engine[engine].req_ready;
    assign engine_rsp_valid[engine] = frame_engine[engine].rsp_valid;
    assign engine_rsp_data[engine] = frame_engine[engine].rsp_data;
    assign engine_rsp_next[engine] = frame_engine[engine].rsp_next_page;
  end

  longint retained_beats = 0;

  always @(posedge clk) if (rst_n && frame_ret.rsp_valid) retained_beats++;

  assign frame_ret.req_valid = engine_req_valid[ENGINES];
  assign frame_ret.req_page = engine_req_page[ENGINES];
  assign frame_ret.req_beat = engine_req_beat[ENGINES];
  assign engine_req_ready[ENGINES] = frame_ret.req_ready;
  assign engine_rsp_valid[ENGINES] = frame_ret.rsp_valid;
  assign engine_rsp_data[ENGINES] = frame_ret.rsp_data;
  assign engine_rsp_next[ENGINES] = frame_ret.rsp_next_page;

  initial engine_req_valid = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      engine_req_valid <= '0;
      for (int engine = 0; engine < FRAME_READERS; engine++) begin
        engine_busy[engine]  = 1'b0;
        engine_wait[engine]  = 1'b0;
        engine_token[engine] = $urandom_range(ENGINE_PERIOD - 1);
        engine_queue[engine].delete();
      end
    end else begin
      for (int engine = 0; engine < FRAME_READERS; engine++) begin
        if (engine_token[engine] < 2 * ENGINE_PERIOD) engine_token[engine]++;
        if (engine_req_valid[engine] && !engine_req_ready[engine]) engine_waits++;
        if (engine_req_valid[engine] && engine_req_ready[engine]) begin
          engine_req_valid[engine] <= 1'b0;
          engine_wait[engine] = 1'b1;
          engine_token[engine] -= ENGINE_PERIOD;
          engine_beats_read++;
        end
        if (engine_rsp_valid[engine]) begin
          int id;
          int beat;
          id   = engine_id[engine];
          beat = engine_beat[engine];
          if (!engine_wait[engine]) begin
            fail($sformatf("engine %0d response without request", engine));
          end else if (engine_rsp_data[engine] !== beat_data(id, beat)) begin
            fail($sformatf("engine %0d data of frame %0d beat %0d", engine, id, beat));
          end
          engine_wait[engine] = 1'b0;
          if (beat % BEATS_PER_PAGE == BEATS_PER_PAGE - 1) begin
            engine_page[engine] = engine_rsp_next[engine];
          end
          engine_beat[engine]++;
          if (engine_beat[engine] == engine_beats[id]) begin
            engine_done[id] = 1'b1;
            engine_busy[engine] = 1'b0;
          end
        end
        if (!engine_busy[engine] && engine_queue[engine].size() != 0) begin
          engine_id[engine]   = engine_queue[engine].pop_front();
          engine_beat[engine] = 0;
          engine_page[engine] = frame_handle[engine_id[engine]];
          engine_busy[engine] = 1'b1;
        end
        if (engine_busy[engine] && !engine_wait[engine] && !engine_req_valid[engine] &&
            engine_token[engine] >= ENGINE_PERIOD &&
            (full_rate() || $urandom_range(
                99
            ) >= STALL_PCT)) begin
          engine_req_valid[engine] <= 1'b1;
          engine_req_page[engine]  <= engine_page[engine];
          engine_req_beat[engine]  <= BEAT_W'(engine_beat[engine] % BEATS_PER_PAGE);
        end
      end
    end
  end

  // Frames go to the least loaded engine as they are released, and every
  // 21st to the retained store's port
  int engine_seen = 0;

  int engine_load[FRAME_READERS];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int engine = 0; engine < FRAME_READERS; engine++) engine_load[engine] = 0;
    end
    for (int engine = 0; engine < FRAME_READERS; engine++) begin
      if (engine_rsp_valid[engine]) engine_load[engine]--;
    end
    while (rst_n && engine_seen < egress_order.size()) begin
      engine_assign = 0;
      for (int engine = 1; engine < ENGINES; engine++) begin
        if (engine_load[engine] < engine_load[engine_assign]) engine_assign = engine;
      end
      if (engine_seen % FRAME_READERS == ENGINES) engine_assign = ENGINES;
      engine_queue[engine_assign].push_back(egress_order[engine_seen]);
      engine_load[engine_assign] += engine_beats[egress_order[engine_seen]];
      engine_seen++;
    end
  end

  // ---------------------------------------------------------------------------
  // Frees
  // ---------------------------------------------------------------------------

  int free_queue[2][$];
  int free_scan = 0;
  int free_wait[$];

  initial begin
    page_free[0].valid = 1'b0;
    page_free[1].valid = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      page_free[0].valid <= 1'b0;
      page_free[1].valid <= 1'b0;
    end else begin
      while (free_scan < egress_order.size()) begin
        free_wait.push_back(egress_order[free_scan]);
        free_scan++;
      end
      for (int index = free_wait.size() - 1; index >= 0; index--) begin
        if (!free_hold && egress_done[free_wait[index]] && engine_done[free_wait[index]]) begin
          free_queue[$urandom_range(1)].push_back(free_wait[index]);
          free_wait.delete(index);
        end
      end
      if (page_free[0].valid && page_free[0].ready) frames_freed++;
      if (page_free[1].valid && page_free[1].ready) frames_freed++;
      if (!page_free[0].valid || page_free[0].ready) begin
        if (free_queue[0].size() != 0) begin
          page_free[0].valid  <= 1'b1;
          page_free[0].handle <= frame_handle[free_queue[0].pop_front()];
        end else begin
          page_free[0].valid <= 1'b0;
        end
      end
      if (!page_free[1].valid || page_free[1].ready) begin
        if (free_queue[1].size() != 0) begin
          page_free[1].valid  <= 1'b1;
          page_free[1].handle <= frame_handle[free_queue[1].pop_front()];
        end else begin
          page_free[1].valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor models
  // ---------------------------------------------------------------------------

  hd_desc_t                              desc_model            [  PAGES];
  bit                                    desc_known            [  PAGES];
  logic     [HANDLE_W-1:0]               desc_egress_expect    [      $];
  logic     [HANDLE_W-1:0]               desc_engine_expect    [ENGINES] [$];
  hd_desc_t                              desc_egress_value     [      $];
  hd_desc_t                              desc_engine_value     [ENGINES] [$];
  logic     [ ENGINES-1:0]               desc_req_valid;
  logic     [ ENGINES-1:0]               desc_req_ready;
  logic     [ ENGINES-1:0][HANDLE_W-1:0] desc_req_handle;
  logic     [ ENGINES-1:0]               desc_rsp_valid;
  logic     [HANDLE_W-1:0]               desc_rsp_handle       [ENGINES];
  hd_desc_t                              desc_rsp_desc         [ENGINES];
  bit                                    desc_active = 1'b0;
  logic     [HANDLE_W-1:0]               desc_check            [      $];
  longint                                desc_checked = 0;
  int                                    desc_known_count = 0;
  longint                                desc_egress_reads = 0;
  longint                                desc_engine_reads = 0;
  longint                                desc_cycles = 0;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_desc
    assign desc_engine[engine].req_valid = desc_req_valid[engine];
    assign desc_engine[engine].req_handle = desc_req_handle[engine];
    assign desc_req_ready[engine] = desc_engine[engine].req_ready;
    assign desc_rsp_valid[engine] = desc_engine[engine].rsp_valid;
    assign desc_rsp_handle[engine] = desc_engine[engine].rsp_handle;
    assign desc_rsp_desc[engine] = desc_engine[engine].rsp_desc;
  end

  function automatic hd_desc_t random_desc();
    logic [$bits(hd_desc_t)-1:0] bits;
    for (int word = 0; word < ($bits(hd_desc_t) + 31) / 32; word++) begin
      bits[32*word+:32] = $urandom();
    end
    return hd_desc_t'(bits);
  endfunction

  function automatic logic [HANDLE_W-1:0] known_handle();
    logic [HANDLE_W-1:0] handle;
    do handle = HANDLE_W'($urandom_range(PAGES - 1)); while (!desc_known[handle]);
    return handle;
  endfunction

  initial begin
    desc_wr.valid = 1'b0;
    desc_egress.req_valid = 1'b0;
    desc_req_valid = '0;
    for (int handle = 0; handle < PAGES; handle++) desc_known[handle] = 1'b0;
  end

  // Reads see a write made in an earlier cycle, so a read never targets the
  // handle written in the same cycle
  always @(posedge clk) begin
    if (rst_n) begin
      logic [HANDLE_W-1:0] handle;
      if (desc_active) desc_cycles++;
      if (desc_egress.rsp_valid) begin
        if (desc_egress_expect.size() == 0) begin
          fail("descriptor response to egress without request");
        end else begin
          logic [HANDLE_W-1:0] want;
          hd_desc_t value;
          want  = desc_egress_expect.pop_front();
          value = desc_egress_value.pop_front();
          if (desc_egress.rsp_handle !== want || desc_egress.rsp_desc !== value) begin
            fail($sformatf("egress descriptor of handle %0d", want));
          end
        end
      end
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (desc_rsp_valid[engine]) begin
          if (desc_engine_expect[engine].size() == 0) begin
            fail($sformatf("descriptor response to engine %0d without request", engine));
          end else begin
            logic [HANDLE_W-1:0] want;
            hd_desc_t value;
            want  = desc_engine_expect[engine].pop_front();
            value = desc_engine_value[engine].pop_front();
            if (desc_rsp_handle[engine] !== want || desc_rsp_desc[engine] !== value) begin
              fail($sformatf("engine %0d descriptor of handle %0d", engine, want));
            end
          end
        end
      end
      if (desc_egress.req_valid && desc_egress.req_ready) begin
        desc_egress_reads++;
        desc_egress_expect.push_back(desc_egress.req_handle);
        desc_egress_value.push_back(desc_model[desc_egress.req_handle]);
      end
      for (int engine = 0; engine < ENGINES; engine++) begin
        if (desc_req_valid[engine] && desc_req_ready[engine]) begin
          desc_engine_reads++;
          desc_engine_expect[engine].push_back(desc_req_handle[engine]);
          desc_engine_value[engine].push_back(desc_model[desc_req_handle[engine]]);
          desc_req_valid[engine] <= 1'b0;
        end
      end

      // A read in the cycle of a write to its handle sees the old descriptor
      if (desc_wr.valid) begin
        desc_model[desc_wr.handle] = desc_wr.desc;
        if (!desc_known[desc_wr.handle]) desc_known_count++;
        desc_known[desc_wr.handle] = 1'b1;
        if (BACK_FRAMES != 0) desc_check.push_back(desc_wr.handle);
      end

      // Beside read-back, each ingress frame gets its descriptor a little
      // after its last beat, as from the parser, and every descriptor
      // written is read back once on the egress port
      if (!desc_active && BACK_FRAMES != 0) begin
        if (ingress_desc.size() != 0 && $urandom_range(99) < 60) begin
          desc_wr.valid  <= 1'b1;
          desc_wr.handle <= frame_handle[ingress_desc.pop_front()];
          desc_wr.desc   <= random_desc();
        end else begin
          desc_wr.valid <= 1'b0;
        end
        if (desc_check.size() != 0) begin
          desc_checked++;
          desc_egress.req_valid  <= 1'b1;
          desc_egress.req_handle <= desc_check.pop_front();
        end else begin
          desc_egress.req_valid <= 1'b0;
        end
      end else begin

        // Next requests: a write to a fresh or known handle, and reads of
        // handles written before this cycle
        handle = HANDLE_W'($urandom_range(PAGES - 1));
        desc_wr.valid  <= desc_active && $urandom_range(99) < 50;
        desc_wr.handle <= handle;
        desc_wr.desc   <= random_desc();
        if (desc_active && desc_known_count != 0) begin
          desc_egress.req_valid  <= 1'b1;
          desc_egress.req_handle <= known_handle();
          for (int engine = 0; engine < ENGINES; engine++) begin
            if (!desc_req_valid[engine] || desc_req_ready[engine]) begin
              desc_req_valid[engine]  <= 1'b1;
              desc_req_handle[engine] <= known_handle();
            end
          end
        end else begin
          desc_egress.req_valid <= 1'b0;
        end
      end
    end else begin
      desc_wr.valid <= 1'b0;
      desc_egress.req_valid <= 1'b0;
      desc_req_valid <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Read-back model
  // ---------------------------------------------------------------------------

  int                  back_reserve_id = BACK_BASE;
  int                  back_reserved_ids           [$];
  int                  back_reserved_pages = 0;
  int                  back_write_id;
  int                  back_write_beat = 0;
  bit                  back_writing = 1'b0;
  int                  back_read_ids               [$];
  int                  back_read_id;
  int                  back_read_beat = 0;
  bit                  back_reading = 1'b0;
  bit                  back_read_wait = 1'b0;
  logic   [PAGE_W-1:0] back_read_page;
  int                  back_frames_read = 0;
  bit                  back_hold = 1'b0;
  longint              back_beats = 0;
  longint              back_reserve_waits = 0;
  longint              back_reserves = 0;

  function automatic int pages_of(int beats);
    return (beats + BEATS_PER_PAGE - 1) / BEATS_PER_PAGE;
  endfunction

  function automatic int back_headroom(int pages);
    return int'(pages_free) - back_reserved_pages - pages;
  endfunction

  initial begin
    seg_wr.res_valid = 1'b0;
    seg_wr.wr_valid = 1'b0;
    frame_seg.req_valid = 1'b0;
  end

  // Reservations run up to BACK_AHEAD frames ahead of the writes
  always @(posedge clk) begin
    if (!rst_n) begin
      seg_wr.res_valid <= 1'b0;
    end else begin
      if (seg_wr.res_valid) begin
        int pages;
        pages = int'(seg_wr.res_pages);
        if (seg_wr.res_ready) begin
          if (back_headroom(pages) < INGRESS_RESERVE_PAGES) begin
            fail($sformatf(
                 "reservation of %0d pages granted with %0d free and %0d reserved",
                 pages,
                 pages_free,
                 back_reserved_pages
                 ));
          end
          back_reserves++;
          back_reserved_pages += pages;
          back_reserved_ids.push_back(back_reserve_id);
          back_reserve_id++;
        end else begin
          back_reserve_waits++;
          if (back_headroom(pages) >= INGRESS_RESERVE_PAGES) begin
            fail($sformatf(
                 "reservation of %0d pages refused with %0d free and %0d reserved",
                 pages,
                 pages_free,
                 back_reserved_pages
                 ));
          end
        end
      end
      if (!seg_wr.res_valid || seg_wr.res_ready) begin
        if (back_reserve_id + int'(seg_wr.res_valid && seg_wr.res_ready) < BACK_BASE + BACK_FRAMES &&
            back_reserved_ids.size() < BACK_AHEAD && !back_hold) begin
          int id;
          id = back_reserve_id;
          frame_beats[id] = random_beats();
          last_bytes[id] = $urandom_range(BEAT_BYTES, 1);
          engine_beats[id] = $urandom_range(frame_beats[id], 1);
          egress_done[id] = 1'b0;
          engine_done[id] = 1'b0;
          seg_wr.res_valid <= 1'b1;
          seg_wr.res_pages <= (PAGE_W + 1)'(pages_of(frame_beats[id]));
        end else begin
          seg_wr.res_valid <= 1'b0;
        end
      end
    end
  end

  // Frame writes in reservation order
  always @(posedge clk) begin
    if (!rst_n) begin
      seg_wr.wr_valid <= 1'b0;
      back_writing = 1'b0;
    end else begin
      if (seg_wr.wr_valid && seg_wr.wr_ready) begin
        back_beats++;
        if (back_write_beat == 0) frame_handle[back_write_id] = seg_wr.wr_handle;
        if (back_write_beat % BEATS_PER_PAGE == 0) back_reserved_pages--;
        back_write_beat++;
        if (seg_wr.wr_last) begin
          desc_model[frame_handle[back_write_id]] = seg_wr.wr_desc;
          desc_check.push_back(frame_handle[back_write_id]);
          back_read_ids.push_back(back_write_id);
          back_writing = 1'b0;
        end
      end
      if (!seg_wr.wr_valid || seg_wr.wr_ready) begin
        if (!back_writing && back_reserved_ids.size() != 0) begin
          back_write_id = back_reserved_ids.pop_front();
          back_write_beat = 0;
          back_writing = 1'b1;
        end
        if (back_writing && (full_rate() || $urandom_range(99) >= STALL_PCT)) begin
          int id;
          bit last;
          id   = back_write_id;
          last = back_write_beat == frame_beats[id] - 1;
          seg_wr.wr_valid <= 1'b1;
          seg_wr.wr_data  <= beat_data(id, back_write_beat);
          seg_wr.wr_first <= back_write_beat == 0;
          seg_wr.wr_last  <= last;
          seg_wr.wr_bytes <= last ? 7'(last_bytes[id]) : 7'(BEAT_BYTES);
          seg_wr.wr_desc  <= random_desc();
        end else begin
          seg_wr.wr_valid <= 1'b0;
        end
      end
    end
  end

  // Each written frame is read back in full on the store's port, one beat
  // at a time, and then released to egress and the engines
  always @(posedge clk) begin
    if (!rst_n) begin
      frame_seg.req_valid <= 1'b0;
      back_reading   = 1'b0;
      back_read_wait = 1'b0;
    end else begin
      if (frame_seg.req_valid && frame_seg.req_ready) begin
        frame_seg.req_valid <= 1'b0;
        back_read_wait = 1'b1;
      end
      if (frame_seg.rsp_valid) begin
        if (!back_read_wait) begin
          fail("read-back response without request");
        end else if (frame_seg.rsp_data !== beat_data(back_read_id, back_read_beat)) begin
          fail($sformatf("read-back data of frame %0d beat %0d", back_read_id, back_read_beat));
        end
        back_read_wait = 1'b0;
        if (back_read_beat % BEATS_PER_PAGE == BEATS_PER_PAGE - 1) begin
          back_read_page = frame_seg.rsp_next_page;
        end
        back_read_beat++;
        if (back_read_beat == frame_beats[back_read_id]) begin
          back_reading = 1'b0;
          back_frames_read++;
          released.push_back(back_read_id);
          released_at.push_back(cycle + RELEASE_GAP);
          frames_written++;
        end
      end
      if (!back_reading && back_read_ids.size() != 0) begin
        back_read_id   = back_read_ids.pop_front();
        back_read_beat = 0;
        back_read_page = frame_handle[back_read_id];
        back_reading   = 1'b1;
      end
      if (back_reading && !back_read_wait && !frame_seg.req_valid) begin
        frame_seg.req_valid <= 1'b1;
        frame_seg.req_page  <= back_read_page;
        frame_seg.req_beat  <= BEAT_W'(back_read_beat % BEATS_PER_PAGE);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Measurements
  // ---------------------------------------------------------------------------

  longint window_ingress = 0;
  longint window_ingress_refused = 0;
  longint window_egress = 0;
  longint window_egress_refused = 0;
  longint window_engine = 0;
  longint window_engine_waits = 0;
  int     queue_peak = 0;

  always @(posedge clk) begin
    if (rst_n && int'(u_dut.queue_count) > queue_peak) queue_peak = int'(u_dut.queue_count);
    if (rst_n && int'(pages_free) + int'(pages_in_use) != PAGES) begin
      fail($sformatf("%0d pages free beside %0d in use", pages_free, pages_in_use));
    end
  end

  // ---------------------------------------------------------------------------
  // Scenario
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic finish_check();
    wait_cycles(50);
    if (pages_in_use != '0) fail($sformatf("%0d pages in use at the end", pages_in_use));
    if (pages_free != (PAGE_W + 1)'(PAGES))
      fail($sformatf("%0d pages free at the end", pages_free));
    if (frames_freed != frames_written) begin
      fail($sformatf("%0d frames freed of %0d", frames_freed, frames_written));
    end
    if (engine_beats_read != 0 && retained_beats == 0) begin
      fail("no beat read on the retained store's port");
    end
  endtask

  initial begin
    fork
      begin
        wait_cycles(MAX_CYCLES);
        $display("ERROR watchdog: %0d frames written, %0d freed", frames_written, frames_freed);
        $display("RESULT: FAIL %s watchdog", TEST);
        $finish;
      end
    join_none

    ingress_hold = (MODE == MODE_DESC);
    egress_hold = (MODE == MODE_EXHAUST || MODE == MODE_RESERVE);
    free_hold = (MODE == MODE_EXHAUST || MODE == MODE_RESERVE);
    back_hold = (MODE == MODE_RESERVE);
    wait_cycles(8);
    rst_n = 1'b1;

    case (MODE)
      MODE_RATE: begin
        longint start_ingress, start_ingress_refused, start_egress, start_egress_refused;
        longint start_engine, start_engine_waits, start_back;
        wait_cycles(RATE_WARMUP);
        start_ingress = ingress_beats;
        start_ingress_refused = ingress_refused;
        start_egress = egress_beats;
        start_egress_refused = egress_refused;
        start_engine = engine_beats_read;
        start_engine_waits = engine_waits;
        start_back = back_beats;
        wait_cycles(RATE_WINDOW);
        window_ingress = ingress_beats - start_ingress;
        window_ingress_refused = ingress_refused - start_ingress_refused;
        window_egress = egress_beats - start_egress;
        window_egress_refused = egress_refused - start_egress_refused;
        window_engine = engine_beats_read - start_engine;
        window_engine_waits = engine_waits - start_engine_waits;
        $display("RATE ingress %0.4f beats/cycle, %0d refused cycles",
                 real'(window_ingress) / RATE_WINDOW, window_ingress_refused);
        $display("RATE egress %0.4f beats/cycle, %0d refused cycles",
                 real'(window_egress) / RATE_WINDOW, window_egress_refused);
        $display("RATE engines %0.4f beats/cycle, %0d refused request cycles",
                 real'(window_engine) / RATE_WINDOW, window_engine_waits);
        $display("RATE write queue peak %0d, pages peak %0d, ingress refused %0d cycles in all",
                 queue_peak, pages_peak, ingress_refused);
        if (window_ingress != longint'(RATE_WINDOW) || ingress_refused != 0) begin
          fail("ingress refused while pages were free");
        end
        // The egress model may find no frame ready for a cycle, which is not the
        // store's doing, so only refusals count against it
        if (window_egress_refused != 0) fail("egress refused below one beat per cycle");
        if (window_engine * 1000 < RATE_WINDOW * 620) fail("engines below 0.62 beats per cycle");
        // Ingress offers a beat in every cycle of the window, so a read-back
        // beat there would have taken an ingress cycle
        if (BACK_FRAMES != 0) begin
          $display("RATE read-back %0d beats in the window, %0d reservations",
                   back_beats - start_back, back_reserves);
          if (back_beats != start_back) fail("read-back beat taken while ingress offered one");
          if (back_reserves == 0) fail("no read-back reservation was made");
        end
        ingress_hold = 1'b1;
        wait (back_frames_read == BACK_FRAMES);
        wait (released.size() == 0 && frames_freed == frames_written);
        finish_check();
      end
      MODE_EXHAUST: begin
        int held;
        held = 0;
        while (held < 64) begin
          @(posedge clk);
          held = (frame_wr.valid && !frame_wr.ready) ? held + 1 : 0;
        end
        $display("EXHAUST ingress held with %0d pages in use after %0d frames", pages_in_use,
                 frames_written);
        if (pages_in_use != (PAGE_W + 1)'(PAGES)) begin
          fail($sformatf("ingress held with %0d pages in use", pages_in_use));
        end
        if (u_dut.write_beat != '0) fail("ingress held inside a page");
        if (pages_free != '0) fail($sformatf("ingress held with %0d pages free", pages_free));
        egress_hold = 1'b0;
        free_hold   = 1'b0;
        wait (write_id == FRAMES && frames_freed == frames_written);
        if (pages_peak != (PAGE_W + 1)'(PAGES)) fail($sformatf("peak %0d", pages_peak));
        finish_check();
      end
      MODE_DESC: begin
        desc_active = 1'b1;
        wait_cycles(6000);
        desc_active = 1'b0;
        wait_cycles(2 * ENGINES);
        $display("DESC %0d egress reads and %0d engine reads in %0d cycles", desc_egress_reads,
                 desc_engine_reads, desc_cycles);
        if (desc_egress_reads < desc_cycles - 4 || desc_engine_reads < desc_cycles - 4) begin
          fail("descriptor reads below one per cycle on a side");
        end
        if (desc_egress_expect.size() != 0) fail("egress descriptor answer missing");
        for (int engine = 0; engine < ENGINES; engine++) begin
          if (desc_engine_expect[engine].size() != 0) fail("engine descriptor answer missing");
        end
      end
      MODE_LINE: begin
        longint back_beats_beside;
        wait (write_id == FRAMES);
        back_beats_beside = back_beats;
        $display("LINE ingress %0d beats in %0d cycles (%0.4f per cycle), %0d refused cycles",
                 ingress_beats, cycle, real'(ingress_beats) / real'(cycle), ingress_refused);
        $display("LINE read-back %0d beats beside ingress (%0.4f per cycle), write queue peak %0d",
                 back_beats_beside, real'(back_beats_beside) / real'(cycle), queue_peak);
        if (ingress_refused != 0) fail("ingress refused beside read-back writes");
        if (back_beats_beside == 0) fail("no read-back beat written beside ingress");
        wait (back_frames_read == BACK_FRAMES && frames_freed == frames_written);
        finish_check();
        if (desc_check.size() != 0) fail("descriptors left unread");
        $display("LINE %0d read-back frames, %0d descriptors checked", back_frames_read,
                 desc_checked);
      end
      MODE_RESERVE: begin
        int held;
        held = 0;
        while (held < 64) begin
          @(posedge clk);
          held = (frame_wr.valid && !frame_wr.ready) ? held + 1 : 0;
        end
        back_hold = 1'b0;
        wait_cycles(500);
        $display("RESERVE %0d pages free, %0d reservations granted, %0d cycles waited", pages_free,
                 back_reserves, back_reserve_waits);
        if (back_reserves != 0) fail("reservation granted below the ingress reserve");
        if (back_reserve_waits < 400) fail("reservation did not wait below the ingress reserve");
        egress_hold = 1'b0;
        free_hold   = 1'b0;
        wait (write_id == FRAMES && back_frames_read == BACK_FRAMES && frames_freed == frames_written);
        finish_check();
        $display("RESERVE %0d read-back frames after %0d waiting cycles", back_frames_read,
                 back_reserve_waits);
      end
      default: begin
        wait (write_id == FRAMES && back_frames_read == BACK_FRAMES && frames_freed == frames_written);
        finish_check();
        if (BACK_FRAMES != 0) begin
          if (desc_check.size() != 0) fail("descriptors left unread");
          $display("TRAFFIC %0d read-back frames, %0d descriptors checked", back_frames_read,
                   desc_checked);
        end
        $display("TRAFFIC %0d frames, pages peak %0d, write queue peak %0d", frames_written,
                 pages_peak, queue_peak);
      end
    endcase

    if (errors == 0) begin
      $display("RESULT: PASS %s", TEST);
    end else begin
      $display("RESULT: FAIL %s %0d errors", TEST, errors);
    end
    $finish;
  end

endmodule
