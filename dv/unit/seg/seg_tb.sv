// =============================================================================
// seg_tb.sv: segment store testbench with its own reference model
// =============================================================================

// Each engine model plays hd_tcp for its flows: it keeps the scan points,
// sends holds for segments above them and advances for in-order ones, and
// scans what is delivered. The reference keeps every flow's runs as ordered
// lists of frames by the rules of the specification, predicts each outcome,
// each delivery and each skipped range, and checks that every stream byte is
// scanned once, in order, or lies in an announced range. The frame store,
// HBM and flow table are behavioural models.
module seg_tb
  import hd_pkg::*;
#(
    parameter string TEST        = "seg_basic",
    parameter int    MODE        = 0,
    parameter int    HOLDER_BITS = 8,
    parameter int    CHUNK_BITS  = 12,
    parameter int    WATERMARK   = 64,
    // Chunks of the region in use, SEGMENT_CHUNKS; 0 takes every chunk built
    parameter int    REGION      = 0,
    // SEGMENT_CHUNKS written smaller while chunks are held (MODE_CUT)
    parameter int    REGION_CUT  = 256,
    // Holds sent back to back, unpaced by the copies behind them
    parameter bit    BURST       = 1'b0,
    parameter int    ENGINES_USED = 4,
    parameter int    FLOWS       = 8,
    parameter int    STREAM      = 20000,
    parameter int    SEGMENT_MAX = 1460,
    parameter int    ORDER       = 0,
    parameter bit    STRESS      = 1'b0,
    parameter int    ERROR_PCT   = 0,
    parameter int    MIN_EVICTIONS = 0,
    parameter int    HELD_FRAMES = 3,
    parameter int    HELD_LENGTH = 100,
    parameter int    MIN_COMPARES = 0,
    parameter bit    PAIR_RESET  = 1'b0,
    // MODE_INSIDE_RUN reset while holds walk their runs
    parameter bit    WALK_RESET  = 1'b0,
    parameter int    MAX_CYCLES  = 300000,
    // Cycles from the deficit to the start of every eviction it needs
    // (MODE_DEFICIT)
    parameter int    DEFICIT_CYCLES = 120
);

  localparam int MODE_TRAFFIC = 0;
  localparam int MODE_HOLES = 1;
  localparam int MODE_BYTES = 2;
  localparam int MODE_TABLE = 3;
  localparam int MODE_RESET = 4;
  localparam int MODE_OVERLAP = 5;
  localparam int MODE_COMPARE = 6;
  localparam int MODE_PAIR = 7;
  localparam int MODE_COMPARE_RESET = 8;
  localparam int MODE_RELEASE = 9;
  localparam int MODE_PAIR_RUN = 10;
  localparam int MODE_ATTACK = 11;
  localparam int MODE_CUT = 12;
  localparam int MODE_INSIDE = 13;
  localparam int MODE_ORDER_BEFORE = 15;
  localparam int MODE_ORDER_DROP = 16;
  localparam int MODE_ORDER_WRAP = 17;
  localparam int MODE_ORDER_RANDOM = 18;
  localparam int MODE_INSIDE_RUN = 14;
  // Kinds of flow in MODE_INSIDE_RUN
  localparam int INSIDE_KINDS = 13;
  localparam int MODE_VICTIM = 19;
  localparam int MODE_DEFICIT = 20;
  localparam int MODE_VICTIM_READ = 21;
  localparam int MODE_TASK_HOLD = 22;
  localparam int MODE_SLOT_NOTE = 23;
  localparam int MODE_COPY_AGE = 24;
  localparam int MODE_RUN_LIMIT = 25;

  localparam int ORDER_RANDOM = 0;
  localparam int ORDER_REVERSE = 1;
  localparam int ORDER_WINDOW = 2;

  localparam int HOLDER_COUNT = 1 << HOLDER_BITS;
  localparam int CHUNK_BUILT = 1 << CHUNK_BITS;

  // Routed modules
  // A run with a routed netlist in place of a module's RTL has none of that
  // module's inner signals, so the counts taken from them are left out.
`ifdef ROUTED_hd_seg_hold
  `define SEG_TB_ROUTED
`endif
`ifdef ROUTED_hd_seg_readback
  localparam bit READBACK_INNER = 1'b0;
  `define SEG_TB_ROUTED
`else
  localparam bit READBACK_INNER = 1'b1;
`endif
`ifdef ROUTED_hd_seg_copy
  `define SEG_TB_ROUTED
`endif
`ifdef ROUTED_hd_seg_flight
  `define SEG_TB_ROUTED
`endif
  localparam int CHUNK_COUNT = (REGION > 0) ? REGION : CHUNK_BUILT;
  // The region as written now, and whether a chunk write past it is allowed
  int region_now = CHUNK_COUNT;
  bit region_strict = 1'b0;
  // SEGMENT_WATERMARK as written now
  int watermark_now = WATERMARK;
  localparam int MODEL_PAGES = 2048;
  localparam int MODEL_RESERVE = 64;
  localparam int REPORT_LIMIT = 30;
  localparam int HEADER = 54;
  localparam int CHUNK_LINES_TB = CHUNK_BYTES / LINE_BYTES;
  localparam int FRAME_CHUNKS = (MAX_FRAME_BYTES + CHUNK_BYTES - 1) / CHUNK_BYTES;
  // Copies behind a held frame in MODE_COPY_AGE, past half a 16-bit count
  localparam int COPY_AGE_COPIES = 32800;
  // End of the 1 MB run of MODE_RUN_LIMIT, which starts at 1
  localparam int RUN_LIMIT = MAX_HELD_BYTES;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle++;

  function automatic void fail(string message);
    errors++;
    if (errors <= REPORT_LIMIT) $display("ERROR %0t: %s", $time, message);
  endfunction

  // A mode that waits on a routed module's inner state can't run on its netlist
  task automatic refuse_routed(string what);
    $display("ERROR %0t: %s is not in the routed netlist", $time, what);
    $display("RESULT: FAIL %s", TEST);
    $finish;
  endtask

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  hd_seg_hold_if hold[ENGINES] ();
  hd_seg_flow_if flow[ENGINES] ();
  hd_seg_dlv_if deliver[ENGINES] ();
  hd_frame_rd_if frame_rd ();
  hd_seg_pbuf_if pbuf_wr ();
  hd_page_free_if page_free ();
  hd_mem_if mem ();
  hd_slot_task_if slot_task ();
  hd_ctl_done_if ctl_done ();
  hd_event_if events ();
  hd_seg_stat_t stats;
  logic [CHUNK_W:0] chunks_free;
  logic [TIME_W-1:0] time_ns;
  logic note_valid = 1'b0;
  logic note_ready;
  logic [HOLDER_W-1:0] note_holder = '0;
  logic [FLOW_ID_W-1:0] note_flow_id = '0;
  logic [SLOT_W-1:0] note_slot = '0;

  // Time starts just below 2^40 ns, so the store's 40-bit arrival times wrap,
  // and a test may move it on by time_shift
  localparam longint TIME_BASE = (64'd1 << 40) - 64'd150000;
  longint time_shift = 0;
  assign time_ns = TIME_W'(cycle) + TIME_W'(TIME_BASE) + TIME_W'(time_shift);

  localparam longint SEGMENT_LINE = (40'h10_0000_0000 >> 4) >> 6;

  hd_seg #(
      .HOLDER_BITS(HOLDER_BITS),
      .CHUNK_BITS (CHUNK_BITS)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .segment_base(HBM_ADDR_W'(40'h10_0000_0000 >> 4)),
      .segment_chunks   ((CHUNK_W + 1)'(region_now)),
      .evict_watermark  ((CHUNK_W + 1)'(watermark_now)),
      .time_ns     (time_ns),
      .hold        (hold),
      .flow        (flow),
      .deliver     (deliver),
      .frame_rd    (frame_rd),
      .pbuf_wr     (pbuf_wr),
      .page_free   (page_free),
      .mem         (mem),
      .slot_task   (slot_task),
      .ctl_done    (ctl_done),
      .events      (events),
      .note_valid     (note_valid),
      .note_ready     (note_ready),
      .note_holder    (note_holder),
      .note_flow_id   (note_flow_id),
      .note_slot      (note_slot),
      .stats       (stats),
      .chunks_free (chunks_free)
  );

  // ---------------------------------------------------------------------------
  // Flows and the reference model
  // ---------------------------------------------------------------------------

  class frame_c;
    int id;
    int flow;
    int dir;
    int offset;
    int length;
    int frame_len;
    int chunks;
    bit drop;
    logic [TIME_W-1:0] arrival;
    byte unsigned bytes[];
  endclass

  // A run as the specification defines it: frames in chain order, start and
  // furthest end in stream offsets, start of the last frame
  class run_c;
    int dir;
    int start;
    int reach;
    int last_start;
    int chunks;
    int ids[$];
  endclass

  class flow_c;
    int index;
    int engine;
    int cell_index;
    logic [FLOW_ID_W-1:0] flow_id;
    logic [SLOT_W-1:0] slot;
    logic [SEQ_W-1:0] isn[2];
    byte unsigned data[2][];
    bit covered[2][];
    int point[2];
    bit holder_valid;
    logic [HOLDER_W-1:0] holder;
    run_c runs[$];
    int pending[$];
    int segment_dir[$];
    int segment_offset[$];
    int segment_length[$];
    bit gone;
    // Holds sent without a slot, as in the cell of the flow's own insert
    bit slotless;
    // Stream offset of direction 0 changed in the next in-order segment that
    // carries it, and the stream offset changed in the next held frame of a
    // direction and start, keyed by dir * 2^24 + start
    int corrupt_advance = -1;
    int corrupt_hold[int];
  endclass

  flow_c flows[$];
  frame_c frames[int];
  int next_frame_id = 1;
  int holders_in_use = 0;
  longint held_count = 0;
  int outcomes = 0;
  longint drop_count[hd_hold_status_e];
  longint evictions_seen = 0;
  longint events_seen = 0;
  longint skipped_bytes = 0;
  longint scanned_bytes = 0;
  longint error_frames = 0;
  int peak_evictions = 0;
  int peak_readbacks = 0;
  longint compares_expected = 0;
  longint conflicts_seen = 0;
  longint drops_seen = 0;
  // Set while a reset abandons the engines' requests
  bit halted = 1'b0;
  longint compares_seen = 0;
  int peak_compares = 0;

  // Frames compared, and compares waiting at once, seen inside the store
`ifndef ROUTED_hd_seg_readback
  always @(posedge clk) if (rst_n && u_dut.u_readback.compared) compares_seen++;
`endif
`ifndef ROUTED_hd_seg_hold
  always @(posedge clk) begin
    if (rst_n && int'(u_dut.u_hold.u_commit.compares) > peak_compares) begin
      peak_compares = int'(u_dut.u_hold.u_commit.compares);
    end
  end
`endif

  function automatic int model_chunks(flow_c f);
    int total = 0;
    foreach (f.runs[r]) total += f.runs[r].chunks;
    return total;
  endfunction

  // Chunks of runs taken for read-back whose frames are not delivered yet
  int reading_chunks = 0;

  function automatic int model_chunks_all();
    int total = reading_chunks;
    foreach (flows[i]) total += model_chunks(flows[i]);
    return total;
  endfunction

  function automatic int backlog_chunks();
    int total = 0;
    foreach (copy_lines[i]) total += (copy_lines[i] + CHUNK_LINES_TB - 1) / CHUNK_LINES_TB;
    return total;
  endfunction

  // Outcome of a hold by the rules; SHARE and TABLE depend on timing and are
  // judged apart
  function automatic hd_hold_status_e model_hold(flow_c f, int dir, int offset, int length,
                                                 output int touched[$]);
    int held = 0;
    int count = 0;
    touched = {};
    foreach (f.runs[r]) held += f.runs[r].reach - f.runs[r].start;
    foreach (f.runs[r]) begin
      if (f.runs[r].dir == dir && !(offset + length < f.runs[r].start) &&
          !(offset > f.runs[r].reach)) begin
        touched.push_back(r);
      end
    end
    count = touched.size();
    if (count > 2) return HOLD_UNCHECKED;
    foreach (touched[t]) begin
      run_c run = f.runs[touched[t]];
      if (run.ids.size() > MAX_HELD_FRAMES && offset + length > run.start && offset < run.reach)
        return HOLD_UNCHECKED;
    end
    if (count == 0 && f.runs.size() == HOLDER_RUNS) return HOLD_HOLES;
    if (held + length > MAX_HELD_BYTES) return HOLD_BYTES;
    return HOLD_HELD;
  endfunction

  // A hold that starts inside a run of three frames or more, or inside the
  // first of two runs it touches, walks the run
  function automatic bit model_walk(flow_c f, int offset, int touched[$]);
    run_c run;
    if (touched.size() == 0 || touched.size() > 2) return 1'b0;
    run = f.runs[touched[0]];
    if (offset < run.start || offset >= run.last_start) return 1'b0;
    return touched.size() == 2 || run.ids.size() > 2;
  endfunction

  // Two neighbours of a run that overlap, and whether their common bytes
  // differ; the later frame in the run never starts before the other
  function automatic bit model_overlap(frame_c first, frame_c second);
    return first.length > 0 && second.length > 0 && second.offset < first.offset + first.length;
  endfunction

  function automatic bit model_pair_differs(frame_c first, frame_c second);
    int to = (first.offset + first.length < second.offset + second.length) ?
        first.offset + first.length : second.offset + second.length;
    for (int at = second.offset; at < to; at++) begin
      if (first.bytes[HEADER+at-first.offset] != second.bytes[HEADER+at-second.offset]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // An in-order segment differs when a byte of it differs from a held frame
  // that starts below its end
  function automatic bit model_differs(flow_c f, int dir, int offset, byte unsigned segment[]);
    int end_offset = offset + segment.size();
    foreach (f.runs[r]) begin
      if (f.runs[r].dir != dir || f.runs[r].start >= end_offset) continue;
      foreach (f.runs[r].ids[i]) begin
        frame_c fr = frames[f.runs[r].ids[i]];
        int to = (fr.offset + fr.length < end_offset) ? fr.offset + fr.length : end_offset;
        if (fr.offset >= end_offset) break;
        compares_expected++;
        for (int at = fr.offset; at < to; at++) begin
          if (fr.bytes[HEADER+at-fr.offset] != segment[at-offset]) return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // A held frame goes into its run after every frame that starts at or below
  // it, and a frame that touches two runs joins them
  function automatic void model_place(flow_c f, frame_c fr, int touched[$]);
    if (touched.size() == 0) begin
      run_c run = new;
      int position = 0;
      run.dir = fr.dir;
      run.start = fr.offset;
      run.reach = fr.offset + fr.length;
      run.last_start = fr.offset;
      run.chunks = fr.chunks;
      run.ids.push_back(fr.id);
      foreach (f.runs[r]) begin
        if (f.runs[r].dir < fr.dir || (f.runs[r].dir == fr.dir && f.runs[r].start < fr.offset))
          position = r + 1;
      end
      f.runs.insert(position, run);
    end else begin
      run_c run = f.runs[touched[0]];
      int position = 0;
      while (position < run.ids.size() && frames[run.ids[position]].offset <= fr.offset) position++;
      run.ids.insert(position, fr.id);
      if (fr.offset < run.start) run.start = fr.offset;
      if (fr.offset >= run.last_start) run.last_start = fr.offset;
      if (fr.offset + fr.length > run.reach) run.reach = fr.offset + fr.length;
      run.chunks += fr.chunks;
      if (touched.size() == 2) begin
        run_c upper = f.runs[touched[1]];
        foreach (upper.ids[i]) run.ids.push_back(upper.ids[i]);
        if (upper.reach > run.reach) run.reach = upper.reach;
        run.last_start = upper.last_start;
        run.chunks += upper.chunks;
        f.runs.delete(touched[1]);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Frame store model
  // ---------------------------------------------------------------------------

  byte unsigned page_data[MODEL_PAGES][PAGE_BYTES];
  int page_next[MODEL_PAGES];
  bit page_used[MODEL_PAGES];
  int page_pool[$];
  int frame_len_of[MODEL_PAGES];
  int reserved = 0;
  int store_frames = 0;

  int spare_page;

  // One page is set aside as the next read-back frame's handle
  function automatic void store_reset();
    page_pool = {};
    for (int page = 0; page < MODEL_PAGES; page++) begin
      page_pool.push_back(page);
      page_used[page] = 1'b0;
    end
    reserved = 0;
    store_frames = 0;
    spare_page = page_pool.pop_front();
  endfunction

  function automatic int store_alloc();
    int page;
    if (page_pool.size() == 0) begin
      $display("ERROR frame store model out of pages");
      $fatal(1, "model out of pages");
    end
    page = page_pool.pop_front();
    page_used[page] = 1'b1;
    return page;
  endfunction

  function automatic int store_frame(byte unsigned bytes[], int given = -1);
    int pages = (bytes.size() + PAGE_BYTES - 1) / PAGE_BYTES;
    int first = (given >= 0) ? given : store_alloc();
    int page = first;
    page_used[first] = 1'b1;
    for (int index = 0; index < pages; index++) begin
      if (index > 0) begin
        int next = store_alloc();
        page_next[page] = next;
        page = next;
      end
      for (int b = 0; b < PAGE_BYTES; b++) begin
        int at = index * PAGE_BYTES + b;
        page_data[page][b] = (at < bytes.size()) ? bytes[at] : 8'h00;
      end
    end
    frame_len_of[first] = bytes.size();
    store_frames++;
    return first;
  endfunction

  function automatic void store_free(int handle, string who);
    int pages = (frame_len_of[handle] + PAGE_BYTES - 1) / PAGE_BYTES;
    int page = handle;
    for (int index = 0; index < pages; index++) begin
      if (!page_used[page]) fail($sformatf("%s frees page %0d, which is free", who, page));
      page_used[page] = 1'b0;
      page_pool.push_back(page);
      page = page_next[page];
    end
    store_frames--;
  endfunction

  function automatic byte unsigned store_byte(int handle, int at);
    int page = handle;
    for (int index = 0; index < at / PAGE_BYTES; index++) page = page_next[page];
    return page_data[page][at%PAGE_BYTES];
  endfunction

  // Frame reads, two cycles, in order
  typedef struct {
    longint due;
    logic [DATA_W-1:0] data;
    logic [PAGE_W-1:0] next;
  } read_rsp_t;
  read_rsp_t read_queue[$];

  always @(posedge clk) begin
    frame_rd.rsp_valid <= 1'b0;
    if (!rst_n) begin
      read_queue = {};
      frame_rd.req_ready <= 1'b0;
    end else begin
      if (frame_rd.req_valid && frame_rd.req_ready) begin
        read_rsp_t entry;
        automatic int page = int'(frame_rd.req_page);
        if (!page_used[page]) fail($sformatf("copy reads page %0d, which is free", page));
        for (int b = 0; b < BEAT_BYTES; b++) begin
          entry.data[8*b+:8] = page_data[page][int'(frame_rd.req_beat)*BEAT_BYTES+b];
        end
        entry.next = PAGE_W'(page_next[page]);
        entry.due = cycle + 2;
        read_queue.push_back(entry);
      end
      if (read_queue.size() > 0 && read_queue[0].due <= cycle) begin
        frame_rd.rsp_valid <= 1'b1;
        frame_rd.rsp_data <= read_queue[0].data;
        frame_rd.rsp_next_page <= read_queue[0].next;
        void'(read_queue.pop_front());
      end
      frame_rd.req_ready <= ($urandom_range(99) < 85);
    end
  end

  // Frees from the store, and read-back writes into it
  int write_handle = -1;
  int write_page = 0;
  int write_at = 0;
  byte unsigned write_bytes[$];
  int written_frames[int];
  hd_desc_t written_desc[int];

  always @(posedge clk) begin
    if (!rst_n) begin
      page_free.ready <= 1'b0;
      pbuf_wr.res_ready <= 1'b0;
      pbuf_wr.wr_ready <= 1'b0;
      write_handle = -1;
    end else begin
      if (page_free.valid && page_free.ready) begin
        store_free(int'(page_free.handle), "the store");
      end
      page_free.ready <= ($urandom_range(99) < 80);

      if (pbuf_wr.res_valid && pbuf_wr.res_ready) begin
        reserved += int'(pbuf_wr.res_pages);
      end
      pbuf_wr.res_ready <= 1'b0;
      if (pbuf_wr.res_valid && !pbuf_wr.res_ready &&
          page_pool.size() - reserved - int'(pbuf_wr.res_pages) >= MODEL_RESERVE) begin
        pbuf_wr.res_ready <= 1'b1;
      end

      if (pbuf_wr.wr_valid && pbuf_wr.wr_ready) begin
        if (pbuf_wr.wr_first) begin
          write_bytes = {};
          write_handle = spare_page;
          if (int'(pbuf_wr.wr_handle) != spare_page) fail("read-back handle is not the next page");
          spare_page = store_alloc();
        end
        for (int b = 0; b < int'(pbuf_wr.wr_bytes); b++) write_bytes.push_back(pbuf_wr.wr_data[8*b+:8]);
        if (pbuf_wr.wr_last) begin
          byte unsigned copy[];
          int handle;
          copy = new[write_bytes.size()];
          foreach (write_bytes[i]) copy[i] = write_bytes[i];
          reserved -= (copy.size() + PAGE_BYTES - 1) / PAGE_BYTES;
          handle = store_frame(copy, write_handle);
          written_desc[handle] = pbuf_wr.wr_desc;
          write_handle = -1;
        end
      end
      pbuf_wr.wr_ready <= ($urandom_range(99) < 85);
    end
    // Set here, after this edge's allocation, so no other process races it
    pbuf_wr.wr_handle <= HANDLE_W'(spare_page);
  end

  // ---------------------------------------------------------------------------
  // HBM model: reads answered out of order after 20 to 120 cycles
  // ---------------------------------------------------------------------------

  // Lines each held frame's copy has still to write, oldest first. A hold may
  // be refused for the write share while COPY_BACKLOG copies are behind.
  localparam int COPY_BACKLOG = 8;
  localparam int PACE = 3;
  // Cycles from a hold's request to its outcome with every engine asking:
  // a round of the op arbiter, the holder pipeline and its hazard wait
  localparam int HOLD_LATENCY_LIMIT = 2 * ENGINES + 3 + 16;
  longint hold_latency_max = 0;
  longint hold_latency_total = 0;
  longint holds_sent = 0;
  longint burst_first = -1;
  longint burst_last = 0;
  longint held_drop_counts = 0;
  longint next_hold = 0;
  int copy_lines[$];
  logic [LINE_W-1:0] hbm[longint];
  bit poisoned[longint];
  // The next line written after a marked hold is poisoned
  bit poison_next = 1'b0;
  typedef struct {
    longint due;
    hd_mem_rsp_t rsp;
  } mem_rsp_t;
  mem_rsp_t mem_queue[$];
  longint mem_reads = 0;
  longint mem_writes = 0;

  always @(posedge clk) begin
    mem.rsp_valid <= 1'b0;
    if (!rst_n) begin
      mem_queue = {};
      copy_lines = {};
      mem.req_ready <= 1'b0;
    end else begin
      if (mem.req_valid && mem.req_ready) begin
        automatic longint line = longint'(mem.req.line);
        if (line < SEGMENT_LINE || line + longint'(mem.req.write ? 0 : mem.req.lines_minus_one) >=
            SEGMENT_LINE + longint'(CHUNK_COUNT) * CHUNK_LINES_TB) begin
          fail($sformatf("line %0h lies outside the segment region of %0d chunks", line,
                         CHUNK_COUNT));
        end
        // After a cut with no copy in flight, every new chunk lies in the region
        if (mem.req.write && region_strict &&
            line >= SEGMENT_LINE + longint'(region_now) * CHUNK_LINES_TB) begin
          fail($sformatf("chunk %0d written past the region of %0d chunks",
                         (line - SEGMENT_LINE) / CHUNK_LINES_TB, region_now));
        end
        if (mem.req.write) begin
          mem_rsp_t entry;
          automatic logic [LINE_W-1:0] old = hbm.exists(line) ? hbm[line] : '0;
          for (int b = 0; b < LINE_BYTES; b++) begin
            if (mem.req.strobe[b]) old[8*b+:8] = mem.req.data[8*b+:8];
          end
          hbm[line] = old;
          mem_writes++;
          if (copy_lines.size() > 0) begin
            copy_lines[0]--;
            if (copy_lines[0] == 0) void'(copy_lines.pop_front());
          end
          if (poisoned.exists(line)) poisoned.delete(line);
          if (poison_next) begin
            poisoned[line] = 1'b1;
            poison_next = 1'b0;
          end
          entry.due = cycle + $urandom_range(60, 10);
          entry.rsp = '0;
          entry.rsp.write = 1'b1;
          entry.rsp.tag = mem.req.tag;
          entry.rsp.last = 1'b1;
          mem_queue.push_back(entry);
        end else begin
          automatic longint due = cycle + $urandom_range(120, 20);
          mem_reads++;
          for (int index = 0; index <= int'(mem.req.lines_minus_one); index++) begin
            mem_rsp_t entry;
            entry.due = due + index;
            entry.rsp = '0;
            entry.rsp.tag = mem.req.tag;
            entry.rsp.index = 2'(index);
            entry.rsp.last = index == int'(mem.req.lines_minus_one);
            entry.rsp.data = hbm.exists(line + index) ? hbm[line+index] : '0;
            entry.rsp.error = poisoned.exists(line + index);
            mem_queue.push_back(entry);
          end
        end
      end
      begin
        automatic int pick = -1;
        foreach (mem_queue[i]) begin
          if (mem_queue[i].due <= cycle && (pick < 0 || mem_queue[i].due < mem_queue[pick].due))
            pick = i;
        end
        if (pick >= 0) begin
          mem.rsp_valid <= 1'b1;
          mem.rsp <= mem_queue[pick].rsp;
          mem_queue.delete(pick);
        end
      end
      mem.req_ready <= ($urandom_range(99) < 75);
    end
  end


  // ---------------------------------------------------------------------------
  // Flow table model and events
  // ---------------------------------------------------------------------------

  typedef struct {
    int flow;
    int tag;
  } evict_task_t;
  evict_task_t evict_queue[ENGINES][$];
  int done_queue[$];
  int victim_class_slack = 1;
  // Flows in the order their eviction tasks were taken
  int evicted_order[$];
  int lowest_free = 1 << 30;
  // Tasks by slot are not taken while set (MODE_VICTIM_READ), nor once
  // tasks_left, when not negative, has run down to zero (MODE_TASK_HOLD)
  bit tasks_held = 1'b0;
  int tasks_left = -1;
  // The task on offer while the model is not ready must stay until taken
  bit task_waiting = 1'b0;
  hd_slot_task_t task_offered;

  always @(posedge clk) begin
    if (rst_n && task_waiting && !slot_task.valid) fail("task by slot withdrawn before it was taken");
    else if (rst_n && task_waiting && slot_task.req != task_offered) begin
      fail($sformatf("task by slot changed from tag %0d to tag %0d before it was taken",
                     task_offered.tag, slot_task.req.tag));
    end
    task_waiting = rst_n && slot_task.valid && !slot_task.ready;
    task_offered = slot_task.req;
  end

  always @(posedge clk) begin
    ctl_done.valid <= 1'b0;
    if (!rst_n) begin
      slot_task.ready <= 1'b0;
      done_queue = {};
    end else begin
      if (slot_task.valid && slot_task.ready) begin
        automatic int found = -1;
        if (tasks_left > 0) tasks_left--;
        foreach (flows[i]) begin
          if (!flows[i].gone && flows[i].slot == slot_task.req.slot &&
              flows[i].flow_id == slot_task.req.flow_id) found = i;
        end
        if (slot_task.req.kind != TASK_EVICT) fail("task by slot of another kind");
        if (found < 0) begin
          done_queue.push_back(-1 - int'(slot_task.req.tag));
        end else begin
          evict_task_t entry;
          automatic int largest = 0;
          automatic int victim = model_chunks(flows[found]) / 64;
          foreach (flows[i]) if (model_chunks(flows[i]) / 64 > largest) largest = model_chunks(flows[i]) / 64;
          if (victim + victim_class_slack < largest) begin
            fail($sformatf("victim flow %0d holds %0d chunks, the largest class is %0d", found,
                           model_chunks(flows[found]), largest));
          end
          evicted_order.push_back(found);
          entry.flow = found;
          entry.tag = int'(slot_task.req.tag);
          evict_queue[flows[found].engine].push_back(entry);
          done_queue.push_back(int'(slot_task.req.tag));
        end
      end
      if (done_queue.size() > 0) begin
        automatic int tag = done_queue.pop_front();
        ctl_done.valid <= 1'b1;
        ctl_done.done <= '{kind: TASK_EVICT, tag: HANDLE_W'((tag < 0) ? -1 - tag : tag),
                           found: tag >= 0, flow_active: tag >= 0, ret: '0};
      end
      slot_task.ready <= !tasks_held && tasks_left != 0 && ($urandom_range(99) < 70);
      if (int'(u_dut.evictions_active) > peak_evictions) peak_evictions = int'(u_dut.evictions_active);
      if (u_dut.ready && int'(chunks_free) < lowest_free) lowest_free = int'(chunks_free);
      if (int'(u_dut.busy_slots) > peak_readbacks) peak_readbacks = int'(u_dut.busy_slots);
    end
  end

  // Expected skipped ranges of each flow's eviction events
  hd_skip_range_t expected_ranges[int][$];
  int last_reason = 0;
  longint eviction_counts = 0;
  // Records of frames lost to HBM errors, which may come before the lane
  // model takes the skipped frame, so they are matched at the end
  hd_skip_range_t lost_expected[int][$];
  hd_skip_range_t lost_seen[int][$];
  longint frame_drop_counts = 0;

  always @(posedge clk) if (rst_n && stats.frame_drop) frame_drop_counts++;

  always @(posedge clk) if (rst_n && stats.eviction) eviction_counts++;
  always @(posedge clk) if (rst_n && stats.held_drop) held_drop_counts++;

  always @(posedge clk) begin
    if (!rst_n) begin
      events.ready <= 1'b0;
    end else begin
      if (events.valid && events.ready) begin
        automatic hd_evict_body_t body = hd_evict_body_t'(events.event_rec.body);
        automatic int found = -1;
        events_seen++;
        last_reason = int'(events.event_rec.hdr.reason);
        if (events.event_rec.hdr.kind != EVENT_EVICTION) fail("event of another kind");
        foreach (flows[i]) if (flows[i].flow_id == events.event_rec.hdr.flow_id) found = i;
        if (found >= 0 && events.event_rec.hdr.reason == 8'd4) begin
          if (events.event_rec.hdr.count != '0 || events.event_rec.hdr.flags != '0) begin
            fail($sformatf("flow %0d lost-frame record with count %0d and flags %0h", found,
                           events.event_rec.hdr.count, events.event_rec.hdr.flags));
          end
          for (int r = 1; r < HOLDER_RUNS; r++) begin
            if (body.ranges[r] != '0) fail($sformatf("flow %0d lost-frame record range %0d not zero",
                                                     found, r));
          end
          lost_seen[found].push_back(body.ranges[0]);
        end else if (found < 0 || !expected_ranges.exists(found) || expected_ranges[found].size() == 0) begin
          fail($sformatf("eviction event of reason %0d for flow ID %h that expects none",
                         events.event_rec.hdr.reason, events.event_rec.hdr.flow_id));
        end else begin
          automatic hd_skip_range_t want[$];
          automatic int index = 0;
          for (int r = 0; r < HOLDER_RUNS; r++) begin
            if (body.ranges[r].valid) want.push_back(body.ranges[r]);
            else if (body.ranges[r] != '0) fail($sformatf("flow %0d event range %0d unused and not zero",
                                                            found, r));
          end
          // Ranges of one event were queued together, ending with a marker
          while (expected_ranges[found].size() > 0 && expected_ranges[found][0].spare != 6'h3F) begin
            automatic hd_skip_range_t range = expected_ranges[found].pop_front();
            if (index >= want.size() || want[index].start_seq != range.start_seq ||
                want[index].length != range.length || want[index].dir != range.dir) begin
              fail($sformatf("flow %0d event range %0d differs from the model", found, index));
            end
            index++;
          end
          if (index != want.size()) fail($sformatf("flow %0d event has %0d ranges, model %0d",
                                                  found, want.size(), index));
          if (expected_ranges[found].size() > 0) void'(expected_ranges[found].pop_front());
        end
      end
      events.ready <= ($urandom_range(99) < 60);
    end
  end

  // ---------------------------------------------------------------------------
  // Engine models
  // ---------------------------------------------------------------------------

  hd_dlv_t delivered[ENGINES][$];
  int credit_queue[ENGINES][$];
  int flow_rsp_count[ENGINES];

  // Engine ports as arrays, so tasks can index them
  logic                           hold_valid        [ENGINES];
  hd_hold_req_t                   hold_req          [ENGINES];
  logic             [ENGINES-1:0] hold_ready;
  logic             [ENGINES-1:0] hold_rsp_valid;
  hd_hold_rsp_t                   hold_rsp          [ENGINES];
  logic                           flow_valid        [ENGINES];
  hd_seg_flow_req_t               flow_req          [ENGINES];
  logic             [ENGINES-1:0] flow_ready;
  logic             [ENGINES-1:0] flow_rsp_valid;
  hd_seg_flow_rsp_t               flow_rsp          [ENGINES];

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    initial begin
      hold_req[engine] = '0;
      flow_req[engine] = '0;
      hold_valid[engine] = 1'b0;
      flow_valid[engine] = 1'b0;
      deliver[engine].credit = 1'b0;
      deliver[engine].credit_cell = '0;
    end

    assign hold[engine].req_valid = hold_valid[engine];
    assign hold[engine].req = hold_req[engine];
    assign hold_ready[engine] = hold[engine].req_ready;
    assign hold_rsp_valid[engine] = hold[engine].rsp_valid;
    assign hold_rsp[engine] = hold[engine].rsp;
    assign flow[engine].req_valid = flow_valid[engine];
    assign flow[engine].req = flow_req[engine];
    assign flow_ready[engine] = flow[engine].req_ready;
    assign flow_rsp_valid[engine] = flow[engine].rsp_valid;
    assign flow_rsp[engine] = flow[engine].rsp;

    always @(posedge clk) begin
      deliver[engine].credit <= 1'b0;
      if (!rst_n) begin
        delivered[engine] = {};
        credit_queue[engine] = {};
      end else begin
        if (deliver[engine].valid) delivered[engine].push_back(deliver[engine].dlv);
        if (flow[engine].rsp_valid) flow_rsp_count[engine]++;
        if (credit_queue[engine].size() > 0 && $urandom_range(99) < 50) begin
          deliver[engine].credit <= 1'b1;
          deliver[engine].credit_cell <= CELL_W'(credit_queue[engine].pop_front());
        end
      end
    end
  end

  function automatic logic [SEQ_W-1:0] seq_of(flow_c f, int dir, int offset);
    return f.isn[dir] + SEQ_W'(offset);
  endfunction

  function automatic void mark_bytes(flow_c f, int dir, int from, int to, bit scanned);
    for (int at = from; at < to; at++) begin
      if (f.covered[dir][at]) fail($sformatf("flow %0d dir %0d byte %0d reached twice", f.index, dir, at));
      f.covered[dir][at] = 1'b1;
    end
    if (scanned) scanned_bytes += to - from;
    else skipped_bytes += to - from;
  endfunction

  // Delivery of one frame or range, checked against the model's next frame
  task automatic take_delivery(int engine, flow_c f, output hd_dlv_t item);
    while (delivered[engine].size() == 0 && !halted) @(posedge clk);
    if (halted) begin
      item = '0;
      return;
    end
    item = delivered[engine].pop_front();
    if (item.cell_index != CELL_W'(f.cell_index)) fail($sformatf("delivery for cell %0d, expected %0d",
                                                           item.cell_index, f.cell_index));
  endtask

  task automatic take_frame(int engine, flow_c f, int id);
    hd_dlv_t item;
    frame_c fr = frames[id];
    int skip;
    take_delivery(engine, f, item);
    if (halted) return;
    skip = f.point[fr.dir] - fr.offset;
    if (skip < 0) skip = 0;
    if (skip > fr.length) skip = fr.length;
    if (item.seq != seq_of(f, fr.dir, fr.offset) || item.dir != 1'(fr.dir) ||
        item.length != SEQ_W'(fr.length)) begin
      fail($sformatf("flow %0d: delivery %s seq %h len %0d, model frame %0d seq %h len %0d",
                     f.index, item.kind.name(), item.seq, item.length, id,
                     seq_of(f, fr.dir, fr.offset), fr.length));
      return;
    end
    if (fr.offset > f.point[fr.dir] && !item.drop && !fr.drop) begin
      fail($sformatf("flow %0d frame %0d delivered above the scan point", f.index, id));
    end
    if (item.kind == DLV_SKIP) begin
      error_frames++;
      if (ERROR_PCT == 0) fail($sformatf("flow %0d frame %0d skipped with no read error", f.index, id));
      if (fr.offset + fr.length > f.point[fr.dir]) begin
        hd_skip_range_t range = '0;
        range.valid = 1'b1;
        range.dir = 1'(fr.dir);
        range.length = 24'(fr.offset + fr.length - f.point[fr.dir]);
        range.start_seq = seq_of(f, fr.dir, f.point[fr.dir]);
        lost_expected[f.index].push_back(range);
        mark_bytes(f, fr.dir, f.point[fr.dir], fr.offset + fr.length, 1'b0);
        f.point[fr.dir] = fr.offset + fr.length;
      end
    end else if (item.kind == DLV_FRAME && (item.drop || fr.drop)) begin
      // A dropped frame is freed unscanned and moves nothing
      if (item.drop != fr.drop) fail($sformatf("flow %0d frame %0d drop %0d, model %0d", f.index, id,
                                               item.drop, fr.drop));
      if (item.drop) drops_seen++;
      if (page_used[int'(item.handle)]) store_free(int'(item.handle), "egress");
      credit_queue[engine].push_back(f.cell_index);
    end else if (item.kind == DLV_FRAME) begin
      int handle = int'(item.handle);
      if (int'(item.skip) != skip) fail($sformatf("flow %0d frame %0d skip %0d, model %0d",
                                                  f.index, id, item.skip, skip));
      if (!page_used[handle]) fail("delivered frame is not in the store");
      else begin
        if (frame_len_of[handle] != fr.frame_len) fail($sformatf("frame %0d comes back %0d bytes long",
                                                                 id, frame_len_of[handle]));
        for (int at = 0; at < fr.frame_len; at++) begin
          if (store_byte(handle, at) != fr.bytes[at]) begin
            fail($sformatf("frame %0d byte %0d differs after read-back", id, at));
            break;
          end
        end
        if (written_desc[handle].tcp.seq != item.seq) fail("read-back descriptor seq differs");
        if (written_desc[handle].timestamp != fr.arrival) begin
          fail($sformatf("frame %0d comes back with time %0h, held at %0h", id,
                         written_desc[handle].timestamp, fr.arrival));
        end
        store_free(handle, "egress");
      end
      if (fr.offset + fr.length > f.point[fr.dir]) begin
        for (int at = f.point[fr.dir]; at < fr.offset + fr.length; at++) begin
          // Changed copies that the rules keep are scanned in MODE_ORDER_RANDOM
          if (fr.bytes[HEADER+at-fr.offset] != f.data[fr.dir][at] && MODE != MODE_ORDER_RANDOM) begin
            fail($sformatf("flow %0d byte %0d scanned from a frame that differs", f.index, at));
            break;
          end
        end
        mark_bytes(f, fr.dir, f.point[fr.dir], fr.offset + fr.length, 1'b1);
        f.point[fr.dir] = fr.offset + fr.length;
      end
      credit_queue[engine].push_back(f.cell_index);
    end else begin
      fail($sformatf("flow %0d: END where frame %0d was due", f.index, id));
    end
    reading_chunks -= fr.chunks;
    frames.delete(id);
  endtask

  task automatic take_gap(int engine, flow_c f, int dir, int to);
    hd_dlv_t item;
    take_delivery(engine, f, item);
    if (halted) return;
    if (item.kind != DLV_SKIP || item.dir != 1'(dir) || item.seq != seq_of(f, dir, f.point[dir]) ||
        item.length != SEQ_W'(to - f.point[dir])) begin
      fail($sformatf("flow %0d: %s seq %h len %0d where the gap %0d..%0d was due", f.index,
                     item.kind.name(), item.seq, item.length, f.point[dir], to));
    end
    mark_bytes(f, dir, f.point[dir], to, 1'b0);
    f.point[dir] = to;
  endtask

  task automatic take_end(int engine, flow_c f, bit holding);
    hd_dlv_t item;
    take_delivery(engine, f, item);
    if (halted) return;
    if (item.kind != DLV_END) fail($sformatf("flow %0d: %s where END was due", f.index, item.kind.name()));
    else if (item.holding != holding) fail($sformatf("flow %0d: END holding %0d, model %0d",
                                                     f.index, item.holding, holding));
  endtask

  // A run as the store delivers it. The store keeps back up to two frames of
  // the run, in sequence order with a kept one first. Each frame is compared
  // with the last kept frame where they overlap, and then with the kept frame
  // before it where that one was not dropped by the last and reaches further
  // or the last was dropped. Of two that differ the later-arrived one (by
  // hold order, which frame IDs follow) is dropped. The first frame kept back
  // leaves when it was dropped, when the run ends, when three are kept back
  // or when it ends at or below the newest frame's start, so frames reach the
  // lane in sequence order. A kept frame behind a dropped one may start above
  // the scan point, and the bytes between are a skipped range.
  longint pair_compares_expected = 0;
  longint pair_compares_seen = 0;

`ifndef ROUTED_hd_seg_readback
  always @(posedge clk) if (rst_n && u_dut.u_readback.pair_compared) pair_compares_seen++;
`endif

  // Holds that walked their run, and predecessors relinked by a walk
  longint walks_seen = 0;
  longint relinks_seen = 0;

`ifndef ROUTED_hd_seg_hold
  always @(posedge clk) begin
    if (rst_n && u_dut.u_hold.walk_start) walks_seen++;
    if (rst_n && u_dut.u_hold.u_walk.record_write) relinks_seen++;
  end
`endif

  // Cycles with no room in the walk queue, and holds refused for it
  longint walk_full_cycles = 0;
  longint walk_refusals = 0;

`ifndef ROUTED_hd_seg_hold
  always @(posedge clk) if (rst_n && !u_dut.u_hold.walk_room) walk_full_cycles++;
`endif

  // Cycles from a hold's first pass leaving S4 for its walk to its outcome
  longint walk_begin[int];
  longint walk_wait_min = -1;
  longint walk_wait_max = 0;

`ifndef ROUTED_hd_seg_hold
  always @(posedge clk) begin
    if (rst_n && u_dut.u_hold.walk_start) walk_begin[int'(u_dut.u_hold.decided.op.holder)] = cycle;
    if (rst_n && u_dut.u_hold.u_commit.is_hold && u_dut.u_hold.u_commit.s4_op.walked) begin
      automatic longint elapsed = cycle - walk_begin[int'(u_dut.u_hold.u_commit.s4_op.holder)];
      if (walk_wait_min < 0 || elapsed < walk_wait_min) walk_wait_min = elapsed;
      if (elapsed > walk_wait_max) walk_wait_max = elapsed;
    end
  end
`endif

  // Conflict counter increments, one for every CONFLICT answer and every
  // held frame dropped
  longint conflict_counts = 0;

  always @(posedge clk) if (rst_n && stats.conflict) conflict_counts++;

  task automatic take_kept(int engine, flow_c f, int id);
    frame_c fr = frames[id];
    if (fr.offset > f.point[fr.dir]) take_gap(engine, f, fr.dir, fr.offset);
    take_frame(engine, f, id);
  endtask

  function automatic void model_pair(int kept, int id);
    pair_compares_expected++;
    if (model_pair_differs(frames[kept], frames[id])) begin
      if (frames[id].id > frames[kept].id) frames[id].drop = 1'b1;
      else frames[kept].drop = 1'b1;
    end
  endfunction

  task automatic take_run(int engine, flow_c f, run_c run);
    int list[$];
    foreach (run.ids[i]) begin
      int id = run.ids[i];
      bit run_last = i == run.ids.size() - 1;
      int upper = -1;
      int lower = -1;
      if (list.size() == 2 && !frames[list[1]].drop) begin
        upper = list[1];
        lower = list[0];
      end else if (list.size() > 0) begin
        upper = list[0];
      end
      if (upper >= 0 && model_overlap(frames[upper], frames[id])) model_pair(upper, id);
      if (lower >= 0 && !frames[id].drop && model_overlap(frames[lower], frames[id]) &&
          (frames[upper].drop || frames[lower].offset + frames[lower].length >
           frames[upper].offset + frames[upper].length)) begin
        model_pair(lower, id);
      end
      list.push_back(id);
      while (list.size() > 0) begin
        frame_c first = frames[list[0]];
        if (!(first.drop || run_last || list.size() > 2 ||
              first.offset + first.length <= frames[id].offset)) break;
        if (first.drop) take_frame(engine, f, list[0]);
        else take_kept(engine, f, list[0]);
        void'(list.pop_front());
      end
    end
  endtask

  task automatic send_flow(int engine, hd_seg_flow_req_t request, output hd_seg_flow_rsp_t response);
    flow_req[engine] <= request;
    flow_valid[engine] <= 1'b1;
    do @(posedge clk); while (!flow_ready[engine] && !halted);
    flow_valid[engine] <= 1'b0;
    if (!halted) do @(posedge clk); while (!flow_rsp_valid[engine] && !halted);
    response = flow_rsp[engine];
  endtask

  // Eviction run by the flow's own engine, as the task by slot would
  task automatic run_eviction(int engine, flow_c f, int tag);
    hd_seg_flow_req_t request = '0;
    hd_seg_flow_rsp_t response;
    bit expect_runs = f.holder_valid && f.runs.size() > 0;
    request.op = SEGOP_EVICT;
    request.cell_index = CELL_W'(f.cell_index);
    request.holder_valid = f.holder_valid;
    request.holder = f.holder;
    request.flow_id = f.flow_id;
    request.tag = EVICT_W'(tag);
    request.seq = seq_of(f, 0, f.point[0]);
    request.end_seq = seq_of(f, 1, f.point[1]);
    // The event is raised with the response and may be taken before the
    // response reaches this engine, so its ranges are expected first
    if (expect_runs) begin
      int point[2] = '{f.point[0], f.point[1]};
      foreach (f.runs[r]) begin
        if (f.runs[r].start > point[f.runs[r].dir]) begin
          hd_skip_range_t range = '0;
          range.valid = 1'b1;
          range.dir = 1'(f.runs[r].dir);
          range.length = 24'(f.runs[r].start - point[f.runs[r].dir]);
          range.start_seq = seq_of(f, f.runs[r].dir, point[f.runs[r].dir]);
          expected_ranges[f.index].push_back(range);
        end
        point[f.runs[r].dir] = f.runs[r].reach;
      end
      begin
        hd_skip_range_t marker = '0;
        marker.spare = 6'h3F;
        expected_ranges[f.index].push_back(marker);
      end
    end
    send_flow(engine, request, response);
    if (response.cell_index != CELL_W'(f.cell_index)) fail("eviction response for another cell");
    if (!expect_runs) begin
      if (response.status != SEGRSP_DONE) fail($sformatf("flow %0d holds nothing, eviction %s",
                                                          f.index, response.status.name()));
      return;
    end
    if (response.status != SEGRSP_RUN) begin
      fail($sformatf("flow %0d eviction answered %s", f.index, response.status.name()));
      return;
    end
    evictions_seen++;
    foreach (f.runs[r]) reading_chunks += f.runs[r].chunks;
    while (f.runs.size() > 0) begin
      run_c run = f.runs.pop_front();
      if (run.start > f.point[run.dir]) take_gap(engine, f, run.dir, run.start);
      take_run(engine, f, run);
    end
    take_end(engine, f, 1'b0);
    f.holder_valid = 1'b0;
    holders_in_use--;
  endtask

  // One segment of a flow, by the sequencer's rules
  task automatic run_segment(int engine, flow_c f, int dir, int offset, int length, output bit done);
    int end_offset = offset + length;
    done = 1'b1;
    if (end_offset <= f.point[dir]) return;
    if (offset <= f.point[dir]) begin
      hd_seg_flow_req_t request = '0;
      hd_seg_flow_rsp_t response;
      int taken = 0;
      int handle;
      bit differs;
      byte unsigned segment[];
      byte unsigned frame_bytes[];
      if (!f.holder_valid) begin
        mark_bytes(f, dir, f.point[dir], end_offset, 1'b1);
        f.point[dir] = end_offset;
        return;
      end
      // The segment's own frame is in the store while the store compares
      segment = new[length];
      foreach (segment[b]) segment[b] = f.data[dir][offset+b];
      if (dir == 0 && f.corrupt_advance >= offset && f.corrupt_advance < end_offset) begin
        segment[f.corrupt_advance-offset] ^= 8'h5A;
        f.corrupt_advance = -1;
      end
      frame_bytes = new[HEADER + length];
      foreach (frame_bytes[b]) frame_bytes[b] = (b < HEADER) ? 8'($urandom) : segment[b-HEADER];
      handle = store_frame(frame_bytes);
      differs = model_differs(f, dir, offset, segment);
      request.op = SEGOP_ADVANCE;
      request.cell_index = CELL_W'(f.cell_index);
      request.holder_valid = 1'b1;
      request.holder = f.holder;
      request.flow_id = f.flow_id;
      request.dir = 1'(dir);
      request.seq = seq_of(f, dir, offset);
      request.end_seq = seq_of(f, dir, end_offset);
      request.handle = HANDLE_W'(handle);
      request.payload_offset = 8'(HEADER);
      send_flow(engine, request, response);
      if (halted) return;
      store_free(handle, "egress");
      foreach (f.runs[r]) if (f.runs[r].dir == dir && f.runs[r].start <= end_offset) taken++;
      if (differs) begin
        // The segment is dropped and sent again unchanged; the flow keeps
        // its runs
        if (response.status != SEGRSP_CONFLICT) fail($sformatf("flow %0d advance %s, model CONFLICT",
                                                                f.index, response.status.name()));
        else if (!response.holding) fail($sformatf("flow %0d CONFLICT without its holder", f.index));
        conflicts_seen++;
        done = 1'b0;
        return;
      end
      mark_bytes(f, dir, f.point[dir], end_offset, 1'b1);
      f.point[dir] = end_offset;
      if (taken == 0) begin
        if (response.status != SEGRSP_NONE) fail($sformatf("flow %0d advance %s, model NONE",
                                                            f.index, response.status.name()));
        return;
      end
      if (response.status != SEGRSP_RUN) begin
        fail($sformatf("flow %0d advance %s, model RUN", f.index, response.status.name()));
        return;
      end
      begin
        run_c taken_runs[$];
        for (int r = 0; r < f.runs.size(); r++) begin
          if (f.runs[r].dir == dir && f.runs[r].start <= end_offset) begin
            reading_chunks += f.runs[r].chunks;
            taken_runs.push_back(f.runs[r]);
            f.runs.delete(r);
            r--;
          end
        end
        if (response.holding != (f.runs.size() > 0)) fail($sformatf(
            "flow %0d advance holding %0d, model %0d", f.index, response.holding, f.runs.size() > 0));
        foreach (taken_runs[r]) take_run(engine, f, taken_runs[r]);
        take_end(engine, f, f.runs.size() > 0);
        if (halted) return;
        if (f.runs.size() == 0) begin
          f.holder_valid = 1'b0;
          holders_in_use--;
        end
      end
    end else begin
      frame_c fr = new;
      hd_hold_req_t request = '0;
      hd_hold_rsp_t response;
      hd_hold_status_e expected;
      int corrupted_at = -1;
      bit walk_needed;
      longint full_before;
      int touched[$];
      int handle;
      fr.id = next_frame_id++;
      fr.flow = f.index;
      fr.dir = dir;
      fr.offset = offset;
      fr.length = length;
      fr.frame_len = HEADER + length;
      fr.chunks = (fr.frame_len + CHUNK_BYTES - 1) / CHUNK_BYTES;
      fr.bytes = new[fr.frame_len];
      foreach (fr.bytes[b]) fr.bytes[b] = 8'($urandom);
      for (int b = 0; b < 4; b++) fr.bytes[b] = 8'(fr.id >> (8 * b));
      for (int b = 0; b < length; b++) fr.bytes[HEADER+b] = f.data[dir][offset+b];
      if (f.corrupt_hold.exists(dir * (1 << 24) + offset)) begin
        corrupted_at = f.corrupt_hold[dir*(1<<24)+offset];
        fr.bytes[HEADER+corrupted_at-offset] ^= 8'hA5;
        f.corrupt_hold.delete(dir * (1 << 24) + offset);
      end
      handle = store_frame(fr.bytes);
      request.cell_index = CELL_W'(f.cell_index);
      request.holder_valid = f.holder_valid;
      request.holder = f.holder;
      request.slot_valid = !f.slotless;
      request.slot = f.slotless ? '0 : f.slot;
      request.flow_id = f.flow_id;
      request.dir = 1'(dir);
      request.scan_point = seq_of(f, dir, f.point[dir]);
      request.seq = seq_of(f, dir, offset);
      request.length = LEN_W'(length);
      request.handle = HANDLE_W'(handle);
      request.frame_len = LEN_W'(fr.frame_len);
      request.payload_offset = 8'(HEADER);
      request.tcp_flags = 8'h10;
      request.timestamp = time_ns;
      fr.arrival = time_ns;
      // Holds are paced like ingress, one frame's beats after the last, and
      // wait while the copies are behind
      if (!BURST) begin
        while (copy_lines.size() >= PACE || cycle < next_hold) @(posedge clk);
        next_hold = cycle + (fr.frame_len + BEAT_BYTES - 1) / BEAT_BYTES + 1;
      end
      expected = model_hold(f, dir, offset, length, touched);
      walk_needed = model_walk(f, offset, touched);
      full_before = walk_full_cycles;
      hold_req[engine] <= request;
      hold_valid[engine] <= 1'b1;
      begin
        longint sent = cycle;
        if (burst_first < 0) burst_first = cycle;
        do @(posedge clk); while (!hold_ready[engine] && !halted);
        hold_valid[engine] <= 1'b0;
        if (!halted) do @(posedge clk); while (!hold_rsp_valid[engine] && !halted);
        if (halted) return;
        holds_sent++;
        burst_last = cycle;
        // A hold that walks its run is answered later by design
        if (!walk_needed) begin
          hold_latency_total += cycle - sent;
          if (cycle - sent > hold_latency_max) hold_latency_max = cycle - sent;
        end
      end
      response = hold_rsp[engine];
      if (response.cell_index != CELL_W'(f.cell_index)) fail("hold response for another cell");
      if (response.status == HOLD_SHARE || response.status == HOLD_TABLE) begin
        // Only a store short of chunks or holders may refuse this way
        // The store keeps a largest frame's chunks spare beyond the frame and
        // the queued copies; its free count is never below the model's
        bit short_chunks = (region_now - model_chunks_all()) <
            backlog_chunks() + fr.chunks + FRAME_CHUNKS + 4;
        bit short_holders = !f.holder_valid && holders_in_use >= HOLDER_COUNT;
        bit copies_behind = copy_lines.size() >= COPY_BACKLOG;
        // or a hold that needs a walk while four wait for theirs
        bit walks_full = walk_needed && walk_full_cycles != full_before;
        if (response.status == HOLD_SHARE && walks_full) walk_refusals++;
        if (expected == HOLD_HELD && !((STRESS && (short_chunks || short_holders)) ||
                                       (response.status == HOLD_SHARE &&
                                        (copies_behind || walks_full)))) begin
          fail($sformatf("flow %0d hold %s with %0d chunks and %0d holders in use (free %0d)",
                         f.index, response.status.name(), model_chunks_all(), holders_in_use,
                         chunks_free));
        end
        if (response.status == HOLD_TABLE && f.holder_valid) fail("TABLE for a flow with a holder");
      end else if (response.status != expected) begin
        fail($sformatf("flow %0d hold at %0d+%0d: %s, model %s", f.index, offset, length,
                       response.status.name(), expected.name()));
      end
      outcomes++;
      if (drop_count.exists(response.status)) drop_count[response.status]++;
      else drop_count[response.status] = 1;
      if (response.status == HOLD_HELD) begin
        if (f.holder_valid && response.holder != f.holder) fail("holder changed on a hold");
        if (!f.holder_valid) holders_in_use++;
        f.holder_valid = 1'b1;
        f.holder = response.holder;
        frames[fr.id] = fr;
        copy_lines.push_back((fr.frame_len + LINE_BYTES - 1) / LINE_BYTES);
        fr.drop = 1'b0;
        model_place(f, fr, touched);
        held_count++;
        if (ERROR_PCT > 0 && $urandom_range(99) < ERROR_PCT) poison_next = 1'b1;
      end else begin
        // A refused copy is sent again with the same change
        store_free(handle, "egress");
        if (corrupted_at >= 0) f.corrupt_hold[dir*(1<<24)+offset] = corrupted_at;
        done = 1'b0;
      end
    end
  endtask


  // Engine process: its flows' segments in the test's order, evictions first
  bit stop_engines = 1'b0;
  int engines_busy = 0;

  int engine_generation = 0;

  task automatic engine_main(int engine);
    int generation = engine_generation;
    flow_c mine[$];
    foreach (flows[i]) if (flows[i].engine == engine && !flows[i].gone) mine.push_back(flows[i]);
    forever begin
      bit work = 1'b0;
      if (stop_engines || halted || generation != engine_generation) return;
      if (evict_queue[engine].size() > 0) begin
        evict_task_t task_entry = evict_queue[engine].pop_front();
        engines_busy++;
        run_eviction(engine, flows[task_entry.flow], task_entry.tag);
        engines_busy--;
        work = 1'b1;
      end else begin
        int order[$];
        foreach (mine[i]) if (mine[i].pending.size() > 0) order.push_back(i);
        if (order.size() > 0) begin
          flow_c f = mine[order[$urandom_range(order.size() - 1)]];
          int index = f.pending.pop_front();
          bit done;
          engines_busy++;
          run_segment(engine, f, f.segment_dir[index], f.segment_offset[index],
                      f.segment_length[index], done);
          engines_busy--;
          if (!done) f.pending.push_back(index);
          work = 1'b1;
        end
      end
      if (!work) @(posedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Flows and segment orders
  // ---------------------------------------------------------------------------

  function automatic void make_flows(int count, int length, int first_index);
    for (int i = 0; i < count; i++) begin
      flow_c f = new;
      int engines = (ENGINES_USED < ENGINES) ? ENGINES_USED : ENGINES;
      f.index = first_index + i;
      f.engine = f.index % engines;
      f.cell_index = (f.index / engines) % CELLS;
      f.flow_id = $urandom;
      f.slot = SLOT_W'($urandom);
      for (int dir = 0; dir < 2; dir++) begin
        // Every other flow starts within a few kilobytes of the wrap
        f.isn[dir] = (f.index % 2 == 0) ? SEQ_W'(32'hFFFF_FFFF - $urandom_range(8000)) : $urandom;
        f.data[dir] = new[length];
        f.covered[dir] = new[length];
        foreach (f.data[dir][b]) f.data[dir][b] = 8'($urandom);
        f.point[dir] = 0;
      end
      flows.push_back(f);
    end
  endfunction

  // Payload of a frame of exactly two chunks
  localparam int FRAME2_PAYLOAD = 2 * CHUNK_BYTES - HEADER;

  // The rest of both directions in order from each direction's scan point,
  // in segments of 1000 bytes
  function automatic void finish_flow(flow_c f, int length);
    for (int dir = 0; dir < 2; dir++) begin
      for (int at = f.point[dir]; at < length; at += 1000) begin
        add_segment(f, dir, at, (at + 1000 < length) ? 1000 : length - at);
      end
    end
  endfunction

  // Cut both directions into segments and order them
  function automatic void cut_segments(flow_c f, int length, int order, int segment_max);
    int cut[$];
    for (int dir = 0; dir < 2; dir++) begin
      int at = 0;
      int dir_cut[$];
      while (at < length) begin
        int size = $urandom_range(segment_max, 1);
        if (at + size > length) size = length - at;
        f.segment_dir.push_back(dir);
        f.segment_offset.push_back(at);
        f.segment_length.push_back(size);
        dir_cut.push_back(f.segment_dir.size() - 1);
        at += size;
      end
      if (order == ORDER_REVERSE) dir_cut.reverse();
      else if (order == ORDER_RANDOM) dir_cut.shuffle();
      else begin
        // Reordered within windows of six segments
        for (int w = 0; w < dir_cut.size(); w += 6) begin
          int last = (w + 5 < dir_cut.size()) ? w + 5 : dir_cut.size() - 1;
          for (int k = last; k > w; k--) begin
            int j = $urandom_range(k, w);
            int t = dir_cut[k];
            dir_cut[k] = dir_cut[j];
            dir_cut[j] = t;
          end
        end
      end
      foreach (dir_cut[i]) cut.push_back(dir_cut[i]);
    end
    // Interleave the two directions
    while (cut.size() > 0) begin
      int pick = $urandom_range(1);
      int index = -1;
      foreach (cut[i]) if (f.segment_dir[cut[i]] == pick) begin index = i; break; end
      if (index < 0) index = 0;
      f.pending.push_back(cut[index]);
      cut.delete(index);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Checks at the end
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic check_streams();
    foreach (flows[i]) begin
      if (flows[i].gone) continue;
      for (int dir = 0; dir < 2; dir++) begin
        int missing = 0;
        foreach (flows[i].covered[dir][b]) if (!flows[i].covered[dir][b]) missing++;
        if (missing > 0) fail($sformatf("flow %0d dir %0d: %0d bytes neither scanned nor announced",
                                        i, dir, missing));
      end
      if (flows[i].runs.size() > 0) fail($sformatf("flow %0d still holds %0d runs", i,
                                                   flows[i].runs.size()));
    end
  endtask

  task automatic check_idle();
    wait_cycles(400);
    if (int'(chunks_free) != region_now) fail($sformatf("%0d of %0d chunks free at the end",
                                                        chunks_free, region_now));
    if (store_frames != 0) fail($sformatf("%0d frames left in the store", store_frames));
    if (frames.size() != 0) fail($sformatf("%0d held frames never came back", frames.size()));
    foreach (expected_ranges[i]) if (expected_ranges[i].size() > 0)
      fail($sformatf("flow %0d: eviction event missing", i));
    foreach (lost_expected[i]) begin
      if (!lost_seen.exists(i) || lost_seen[i].size() != lost_expected[i].size()) begin
        fail($sformatf("flow %0d: %0d lost-frame records, model %0d", i,
                       lost_seen.exists(i) ? lost_seen[i].size() : 0, lost_expected[i].size()));
      end else begin
        foreach (lost_expected[i][k]) if (lost_seen[i][k] != lost_expected[i][k])
          fail($sformatf("flow %0d lost-frame record %0d differs from the model", i, k));
      end
    end
    foreach (lost_seen[i]) if (!lost_expected.exists(i))
      fail($sformatf("flow %0d: %0d lost-frame records, model none", i, lost_seen[i].size()));
    if (frame_drop_counts != error_frames) fail($sformatf("%0d frames counted dropped, %0d lost",
                                                          frame_drop_counts, error_frames));
  endtask

  task automatic run_engines();
    stop_engines = 1'b0;
    engine_generation++;
    for (int engine = 0; engine < ENGINES_USED; engine++) begin
      fork
        automatic int e = engine;
        engine_main(e);
      join_none
    end
  endtask

  task automatic wait_drained();
    bit busy;
    do begin
      wait_cycles(50);
      busy = 1'b0;
      foreach (flows[i]) if (!flows[i].gone && flows[i].pending.size() > 0) busy = 1'b1;
      for (int e = 0; e < ENGINES; e++) if (evict_queue[e].size() > 0) busy = 1'b1;
      if (engines_busy != 0) busy = 1'b1;
    end while (busy);
  endtask

  // The binder's note of a slot given to a holding flow by its insert
  task automatic send_note(flow_c f);
    note_holder <= f.holder;
    note_flow_id <= f.flow_id;
    note_slot <= f.slot;
    note_valid <= 1'b1;
    do @(posedge clk); while (!note_ready);
    note_valid <= 1'b0;
    f.slotless = 1'b0;
  endtask

  // Flows whose holdings the test left behind are released as at teardown
  task automatic release_all();
    foreach (flows[i]) begin
      flow_c f = flows[i];
      if (f.gone || !f.holder_valid) continue;
      begin
        hd_seg_flow_req_t request = '0;
        hd_seg_flow_rsp_t response;
        int point[2] = '{f.point[0], f.point[1]};
        request.op = SEGOP_RELEASE;
        request.cell_index = CELL_W'(f.cell_index);
        request.holder_valid = 1'b1;
        request.holder = f.holder;
        request.flow_id = f.flow_id;
        request.seq = seq_of(f, 0, f.point[0]);
        request.end_seq = seq_of(f, 1, f.point[1]);
        foreach (f.runs[r]) begin
          if (f.runs[r].start > point[f.runs[r].dir]) begin
            hd_skip_range_t range = '0;
            range.valid = 1'b1;
            range.dir = 1'(f.runs[r].dir);
            range.length = 24'(f.runs[r].start - point[f.runs[r].dir]);
            range.start_seq = seq_of(f, f.runs[r].dir, point[f.runs[r].dir]);
            expected_ranges[f.index].push_back(range);
          end
          point[f.runs[r].dir] = f.runs[r].reach;
        end
        begin
          hd_skip_range_t marker = '0;
          marker.spare = 6'h3F;
          expected_ranges[f.index].push_back(marker);
        end
        send_flow(f.engine, request, response);
        if (response.status != SEGRSP_RUN) fail($sformatf("release of flow %0d answered %s", i,
                                                          response.status.name()));
        foreach (f.runs[r]) reading_chunks += f.runs[r].chunks;
        while (f.runs.size() > 0) begin
          run_c run = f.runs.pop_front();
          if (run.start > f.point[run.dir]) take_gap(f.engine, f, run.dir, run.start);
          take_run(f.engine, f, run);
        end
        take_end(f.engine, f, 1'b0);
        f.holder_valid = 1'b0;
        holders_in_use--;
        // The rest of the stream is not sent again, so it counts as skipped
        for (int dir = 0; dir < 2; dir++) begin
          foreach (f.covered[dir][b]) if (!f.covered[dir][b]) f.covered[dir][b] = 1'b1;
        end
        f.pending = {};
      end
    end
  endtask

  // A release from a lane whose context names a holder that has since
  // passed to another flow: answered DONE without a holder, no event, and
  // the holder's runs stay with their flow
  longint wrong_releases = 0;

  task automatic release_wrong_flow(flow_c f);
    hd_seg_flow_req_t request = '0;
    hd_seg_flow_rsp_t response;
    int events_before = int'(events_seen);
    request.op = SEGOP_RELEASE;
    request.cell_index = CELL_W'(f.cell_index);
    request.holder_valid = 1'b1;
    request.holder = f.holder;
    request.flow_id = ~f.flow_id;
    request.seq = seq_of(f, 0, f.point[0]);
    request.end_seq = seq_of(f, 1, f.point[1]);
    send_flow(f.engine, request, response);
    if (response.status != SEGRSP_DONE || response.holding) begin
      fail($sformatf("release of flow %0d under another flow ID answered %s, holding %0d", f.index,
                     response.status.name(), response.holding));
    end
    wait_cycles(200);
    if (int'(events_seen) != events_before) begin
      fail($sformatf("release of flow %0d under another flow ID raised an event", f.index));
    end
    if (delivered[f.engine].size() != 0) begin
      fail($sformatf("engine %0d got a delivery from a release under another flow ID", f.engine));
    end
    wrong_releases++;
  endtask

  // ---------------------------------------------------------------------------
  // Scenario
  // ---------------------------------------------------------------------------

  function automatic void add_segment(flow_c f, int dir, int offset, int length);
    f.segment_dir.push_back(dir);
    f.segment_offset.push_back(offset);
    f.segment_length.push_back(length);
    f.pending.push_back(f.segment_dir.size() - 1);
  endfunction

  task automatic report();
    $display("%s: %0d held, %0d evictions, %0d events, peak %0d evictions and %0d read-backs",
             TEST, held_count, evictions_seen, events_seen, peak_evictions, peak_readbacks);
    $display("%s: %0d bytes scanned, %0d announced skipped, %0d frames skipped on read errors",
             TEST, scanned_bytes, skipped_bytes, error_frames);
    $display("%s: %0d frames compared (model %0d), %0d conflicts, %0d drops, peak %0d compares",
             TEST, compares_seen, compares_expected, conflicts_seen, drops_seen, peak_compares);
    $display("%s: %0d held pairs compared (model %0d)", TEST, pair_compares_seen,
             pair_compares_expected);
    $display("%s: region %0d of %0d chunks, watermark %0d, lowest free %0d", TEST, CHUNK_COUNT,
             CHUNK_BUILT, watermark_now, lowest_free);
    foreach (drop_count[status]) $display("%s: outcome %s x %0d", TEST, status.name(), drop_count[status]);
  endtask

  initial begin
    store_reset();
    fork
      begin
        wait_cycles(MAX_CYCLES);
        report();
        foreach (flows[i]) $display("state: flow %0d engine %0d cell %0d point %0d/%0d runs %0d pending %0d holder %0d/%0d",
          i, flows[i].engine, flows[i].cell_index, flows[i].point[0], flows[i].point[1], flows[i].runs.size(),
          flows[i].pending.size(), flows[i].holder_valid, flows[i].holder);
`ifndef SEG_TB_ROUTED
        $display("state: walk %0d busy %0d ring_busy %h head %0d tail %0d queue_valid %0d out_valid %0d",
          u_dut.u_readback.u_read.walk, u_dut.busy_slots, u_dut.u_readback.u_write.ring_busy, u_dut.u_readback.u_write.ring_head,
          u_dut.u_readback.u_write.ring_tail, u_dut.u_readback.u_write.queue_valid, u_dut.u_readback.u_write.out_valid);
        $display("state: copy active %0d held %0d inflight %0d buf %0d left %0d known %0d link %0d frame_valid %0d write_open %0d wleft %0d mem_valid %0d alloc %0d free_valid %0d free_count %0d queued %0d copies in flight %0d promised %0d",
          u_dut.u_copy.read_active, u_dut.u_copy.request_held, u_dut.u_copy.inflight, u_dut.u_copy.buffer_count,
          u_dut.u_copy.cursor_left, u_dut.u_copy.page_known, u_dut.u_copy.link_valid, u_dut.u_copy.frame_valid,
          u_dut.u_copy.write_open, u_dut.u_copy.write_left, u_dut.u_copy.mem_valid, u_dut.u_copy.alloc_valid,
          u_dut.u_copy.free_valid, u_dut.u_copy.free_count, u_dut.u_copy.frames_queued, u_dut.u_flight.count, u_dut.u_hold.u_commit.promised);
        for (int k = 0; k < 12; k++) $display("state: slot %0d active %0d state %0d deliver %0d eng %0d cell %0d ahead %0d und %0d run %0d frame %0d last %0d",
          k, u_dut.u_readback.u_read.slots[k].active, u_dut.u_readback.u_read.slots[k].state, u_dut.u_readback.u_read.slots[k].deliver,
          u_dut.u_readback.u_read.slots[k].engine, u_dut.u_readback.u_read.slots[k].cell_index, u_dut.u_readback.u_read.slots[k].ahead,
          u_dut.u_readback.u_read.slots[k].undelivered, u_dut.u_readback.u_read.slots[k].run_index, u_dut.u_readback.u_read.slots[k].frame, u_dut.u_readback.u_read.slots[k].last);
`endif
        $display("RESULT: FAIL %s watchdog", TEST);
        $finish;
      end
    join_none

    wait_cycles(8);
    rst_n = 1'b1;
    // The allocator and classes sweep their RAMs after reset
    wait_cycles(4 * (1 << (HOLDER_BITS + 1)) + CHUNK_COUNT / 64 + 300);

    case (MODE)
      MODE_HOLES: begin
        // Nine disjoint segments above the scan point, then the rest in order
        make_flows(FLOWS, STREAM, 0);
        foreach (flows[i]) begin
          for (int k = 9; k >= 1; k--) add_segment(flows[i], 0, 2000 * k, 500);
          for (int at = 0; at < STREAM; at += 500) add_segment(flows[i], 0, at, 500);
          for (int at = 0; at < STREAM; at += 1000) add_segment(flows[i], 1, at, 1000);
        end
        run_engines();
        wait_drained();
        if (!drop_count.exists(HOLD_HOLES) || drop_count[HOLD_HOLES] < FLOWS) begin
          fail("the ninth hole was not refused");
        end
      end
      MODE_BYTES: begin
        // Segments above a hole until the flow passes 1 MB
        make_flows(FLOWS, STREAM, 0);
        foreach (flows[i]) begin
          for (int at = 1460; at < STREAM; at += 1460) begin
            add_segment(flows[i], 0, at, (at + 1460 <= STREAM) ? 1460 : STREAM - at);
          end
          add_segment(flows[i], 0, 0, 1460);
          add_segment(flows[i], 1, 0, STREAM);
        end
        run_engines();
        wait_drained();
        if (!drop_count.exists(HOLD_BYTES)) fail("the 1 MB limit never refused a segment");
      end
      MODE_TABLE: begin
        // More flows than holders, each with one small hole
        make_flows(FLOWS, STREAM, 0);
        foreach (flows[i]) begin
          add_segment(flows[i], 0, 100, STREAM - 100);
        end
        run_engines();
        wait (outcomes >= FLOWS);
        foreach (flows[i]) begin
          add_segment(flows[i], 0, 0, 100);
          add_segment(flows[i], 1, 0, STREAM);
        end
        wait_drained();
        if (!drop_count.exists(HOLD_TABLE)) fail("a full holder table never refused a segment");
      end
      MODE_OVERLAP: begin
        // Held segments that overlap each other: in front, behind, inside,
        // filling a hole between two runs, and across three runs
        make_flows(FLOWS, STREAM, 0);
        foreach (flows[i]) begin
          add_segment(flows[i], 0, 3000, 1000);
          add_segment(flows[i], 0, 2500, 1000);
          add_segment(flows[i], 0, 3800, 700);
          add_segment(flows[i], 0, 3100, 200);
          add_segment(flows[i], 0, 6000, 500);
          add_segment(flows[i], 0, 4400, 1700);
          add_segment(flows[i], 0, 8000, 400);
          add_segment(flows[i], 0, 8600, 200);
          add_segment(flows[i], 0, 9000, 400);
          add_segment(flows[i], 0, 7900, 1600);
          add_segment(flows[i], 0, 0, 2600);
          add_segment(flows[i], 0, 2600, STREAM - 2600);
          add_segment(flows[i], 1, 0, STREAM);
        end
        run_engines();
        wait_drained();
        if (!drop_count.exists(HOLD_UNCHECKED)) fail("no overlap was refused as unchecked");
      end
      MODE_COMPARE: begin
        // Held frames of HELD_LENGTH bytes from 1100 on, then a segment from
        // the scan point at 1000 over all of them, changed in every other
        // flow inside one held frame, then the rest in order
        automatic int run_end = 1100 + HELD_FRAMES * HELD_LENGTH;
        automatic int length = run_end + 600;
        make_flows(FLOWS, length, 0);
        foreach (flows[i]) begin
          add_segment(flows[i], 0, 0, 1000);
          for (int k = 0; k < HELD_FRAMES; k++) add_segment(flows[i], 0, 1100 + k * HELD_LENGTH, HELD_LENGTH);
        end
        run_engines();
        wait (held_count >= FLOWS * HELD_FRAMES);
        foreach (flows[i]) begin
          if (i % 2 == 1) begin
            flows[i].corrupt_advance = 1100 + ((i / 2) % HELD_FRAMES) * HELD_LENGTH + (i * 7) % HELD_LENGTH;
          end
          add_segment(flows[i], 0, 1000, run_end - 1000);
          add_segment(flows[i], 0, run_end, length - run_end);
          add_segment(flows[i], 1, 0, length);
        end
        wait_drained();
        if (conflicts_seen != FLOWS / 2) fail($sformatf("%0d conflicts, %0d flows changed", conflicts_seen,
                                                         FLOWS / 2));
      end
      MODE_PAIR: begin
        // Two held frames that overlap by 100 bytes, the later one changed
        // in every other flow, then the segment that reaches them
        make_flows(FLOWS, 3000, 0);
        foreach (flows[i]) begin
          if (i % 2 == 1) flows[i].corrupt_hold[1200] = 1250;
          add_segment(flows[i], 0, 0, 1000);
          add_segment(flows[i], 0, 1100, 200);
          add_segment(flows[i], 0, 1200, 200);
        end
        run_engines();
        wait (held_count >= 2 * FLOWS);
        foreach (flows[i]) begin
          add_segment(flows[i], 0, 1000, 100);
          add_segment(flows[i], 0, 1200, 200);
          add_segment(flows[i], 0, 1400, 1600);
          add_segment(flows[i], 1, 0, 3000);
        end
        wait_drained();
        if (drops_seen != FLOWS / 2) fail($sformatf("%0d frames dropped, %0d changed", drops_seen,
                                                     FLOWS / 2));
      end
      MODE_RELEASE: begin
        // Flows hold runs in both directions. Every other one first meets a
        // release under another flow ID, which must leave its runs, and then
        // every flow is released by its lane with its frames delivered.
        make_flows(FLOWS, STREAM, 0);
        foreach (flows[i]) begin
          for (int k = 4; k >= 1; k--) add_segment(flows[i], 0, 1500 * k, 700);
          add_segment(flows[i], 0, 1500 * 2 + 600, 600);
          for (int k = 3; k >= 1; k--) add_segment(flows[i], 1, 2000 * k, 900);
        end
        run_engines();
        wait_drained();
        stop_engines = 1'b1;
        wait (engines_busy == 0);
        foreach (flows[i]) if (i % 2 == 0) release_wrong_flow(flows[i]);
        if (wrong_releases != (FLOWS + 1) / 2) fail($sformatf("%0d releases under another flow ID",
                                                               wrong_releases));
      end
      MODE_PAIR_RUN: begin
        // Runs of overlapping held frames, the copies of their common bytes
        // changed by the bits of the flow index so that every combination of
        // kept and dropped neighbours is met. A changed byte always lies where
        // another copy is kept, since the kept copies are the ones scanned.
        automatic int drops_expected = 0;
        make_flows(FLOWS, 6000, 0);
        foreach (flows[i]) begin
          automatic bit [3:0] bits = 4'(i);
          automatic bit c_dropped = bits[2] && !bits[1];
          if (bits[0]) flows[i].corrupt_hold[1050] = 1120;
          if (bits[1]) flows[i].corrupt_hold[1250] = 1280;
          if (c_dropped) flows[i].corrupt_hold[1400] = 1420;
          if (bits[3] && !c_dropped) flows[i].corrupt_hold[1650] = 1680;
          if (bits[2]) flows[i].corrupt_hold[bits[1] ? 2500 : 2700] = 2750;
          if (bits[3]) flows[i].corrupt_hold[(1 << 24) + 3300] = 3350;
          drops_expected += int'(bits[0]) + int'(bits[1]) + int'(c_dropped) +
              int'(bits[3] && !c_dropped) + int'(bits[2]) + int'(bits[3]);
          add_segment(flows[i], 0, 0, 1000);
          add_segment(flows[i], 0, 1100, 200);
          add_segment(flows[i], 0, 1250, 200);
          add_segment(flows[i], 0, 1400, 300);
          add_segment(flows[i], 0, 1050, 100);
          add_segment(flows[i], 0, 1650, 200);
          if (bits[1]) begin
            add_segment(flows[i], 0, 2700, 300);
            add_segment(flows[i], 0, 2500, 300);
          end else begin
            add_segment(flows[i], 0, 2500, 300);
            add_segment(flows[i], 0, 2700, 300);
          end
          add_segment(flows[i], 1, 3000, 400);
          add_segment(flows[i], 1, 3300, 300);
          add_segment(flows[i], 1, 4000, 200);
        end
        run_engines();
        wait (held_count >= 10 * FLOWS);
        foreach (flows[i]) begin
          add_segment(flows[i], 0, 1000, 50);
          add_segment(flows[i], 0, 1050, 1450);
          add_segment(flows[i], 0, 2500, 3500);
        end
        if (PAIR_RESET) begin
          // Reset while two held frames are compared, then new flows
`ifdef ROUTED_hd_seg_readback
          refuse_routed("the pair compare state");
`else
          wait (u_dut.u_readback.u_cmp.state != 3'd0 && u_dut.u_readback.u_cmp.keep && pair_compares_seen > 2);
`endif
          $display("%s: reset with %0d held pairs compared", TEST, pair_compares_seen);
          halted = 1'b1;
          rst_n <= 1'b0;
          wait (engines_busy == 0);
          wait_cycles(10);
          foreach (flows[i]) flows[i].gone = 1'b1;
          for (int e = 0; e < ENGINES; e++) begin
            hold_valid[e] <= 1'b0;
            flow_valid[e] <= 1'b0;
          end
          frames.delete();
          expected_ranges.delete();
          reading_chunks = 0;
          holders_in_use = 0;
          copy_lines = {};
          store_reset();
          poisoned.delete();
          halted = 1'b0;
          rst_n <= 1'b1;
          wait_cycles(4 * (1 << (HOLDER_BITS + 1)) + CHUNK_COUNT / 64 + 300);
          make_flows(FLOWS, STREAM, FLOWS);
          foreach (flows[i]) if (!flows[i].gone) cut_segments(flows[i], STREAM, ORDER, SEGMENT_MAX);
          run_engines();
          wait_drained();
        end else begin
          wait_drained();
          release_all();
          if (drops_seen != drops_expected) fail($sformatf("%0d frames dropped, %0d expected",
                                                           drops_seen, drops_expected));
        end
      end
      MODE_ATTACK: begin
        // The attack flows of use case 3, one kind in three: nine holes, a
        // held pair that differs with an in-order segment that differs from
        // the first frame, and a segment over three runs. Every fourth flow
        // has its sequence numbers wrap 149 bytes into the stream.
        automatic int conflicts_expected = 0;
        automatic int unchecked_expected = 0;
        make_flows(FLOWS, STREAM, 0);
        foreach (flows[i]) begin
          if (i % 4 == 0) flows[i].isn[0] = SEQ_W'(32'hFFFF_FFFF - 148);
          case (i % 3)
            0: begin
              for (int hole = 0; hole < 9; hole++) add_segment(flows[i], 0, 200 + 300 * hole, 100);
              add_segment(flows[i], 0, 0, STREAM);
            end
            1: begin
              flows[i].corrupt_hold[140] = 150;
              flows[i].corrupt_advance = 130;
              add_segment(flows[i], 0, 100, 120);
              add_segment(flows[i], 0, 140, 120);
              add_segment(flows[i], 0, 0, 160);
              add_segment(flows[i], 0, 0, 100);
              add_segment(flows[i], 0, 220, STREAM - 220);
              conflicts_expected++;
            end
            default: begin
              for (int part = 0; part < 3; part++) add_segment(flows[i], 0, 1000 + 200 * part, 100);
              add_segment(flows[i], 0, 1050, 400);
              add_segment(flows[i], 0, 0, 1000);
              add_segment(flows[i], 0, 1500, STREAM - 1500);
              unchecked_expected++;
            end
          endcase
          add_segment(flows[i], 1, 0, STREAM);
        end
        run_engines();
        wait_drained();
        if (conflicts_seen != conflicts_expected) begin
          fail($sformatf("%0d in-order segments answered CONFLICT, %0d expected", conflicts_seen,
                         conflicts_expected));
        end
        if (drops_seen != conflicts_expected) begin
          fail($sformatf("%0d held frames dropped, %0d expected", drops_seen, conflicts_expected));
        end
        if (!drop_count.exists(HOLD_UNCHECKED) || drop_count[HOLD_UNCHECKED] < unchecked_expected) begin
          fail($sformatf("fewer than %0d holds answered UNCHECKED", unchecked_expected));
        end
        if (!drop_count.exists(HOLD_HOLES)) fail("the ninth hole was not refused");
      end
      MODE_CUT: begin
        // Every flow holds a segment above a hole, the region is cut below
        // the chunks in use, the holes are filled, and then a segment above
        // a second hole is held in a third of the flows
        make_flows(FLOWS, 5400, 0);
        foreach (flows[i]) add_segment(flows[i], 0, 2000, 1400);
        run_engines();
        wait (held_count >= FLOWS);
        stop_engines = 1'b1;
        wait (engines_busy == 0);
        while (copy_lines.size() > 0) @(posedge clk);
        wait_cycles(200);
        $display("%s: region cut from %0d to %0d chunks with %0d in use", TEST, region_now,
                 REGION_CUT, CHUNK_COUNT - int'(chunks_free));
        region_now = REGION_CUT;
        wait_cycles(2);
        region_strict = 1'b1;
        foreach (flows[i]) add_segment(flows[i], 0, 0, 2000);
        run_engines();
        wait_drained();
        stop_engines = 1'b1;
        wait (engines_busy == 0);
        if (int'(chunks_free) != REGION_CUT) begin
          fail($sformatf("%0d chunks free after the holes were filled, region %0d", chunks_free,
                         REGION_CUT));
        end
        foreach (flows[i]) begin
          if (i % 3 == 0) begin
            add_segment(flows[i], 0, 4000, 1400);
            add_segment(flows[i], 0, 3400, 600);
          end else begin
            add_segment(flows[i], 0, 3400, 2000);
          end
          add_segment(flows[i], 1, 0, 5400);
        end
        run_engines();
        wait_drained();
        if (held_count < FLOWS + (FLOWS + 2) / 3) fail($sformatf("%0d segments held", held_count));
      end
      MODE_INSIDE: begin
        // A run of two frames, [300, 400) and [400, 500), then a copy that
        // starts inside its first frame: an exact copy, [350, 450) or
        // [320, 380), changed in every other flow, then the rest in order
        automatic int drops_expected = 0;
        make_flows(FLOWS, 2000, 0);
        foreach (flows[i]) begin
          add_segment(flows[i], 0, 0, 100);
          add_segment(flows[i], 0, 300, 100);
          add_segment(flows[i], 0, 400, 100);
        end
        run_engines();
        wait (held_count >= 2 * FLOWS);
        foreach (flows[i]) begin
          automatic int start = (i % 3 == 0) ? 300 : ((i % 3 == 1) ? 350 : 320);
          automatic int length = (i % 3 == 0) ? 100 : ((i % 3 == 1) ? 100 : 60);
          if (i % 2 == 1) begin
            flows[i].corrupt_hold[start] = start + 10;
            drops_expected++;
          end
          add_segment(flows[i], 0, start, length);
        end
        wait (held_count >= 3 * FLOWS);
        foreach (flows[i]) begin
          add_segment(flows[i], 0, 100, 200);
          add_segment(flows[i], 0, 500, 1500);
          add_segment(flows[i], 1, 0, 2000);
        end
        wait_drained();
        if (drop_count.exists(HOLD_UNCHECKED)) begin
          fail($sformatf("%0d copies inside a run refused as unchecked", drop_count[HOLD_UNCHECKED]));
        end
        if (drops_seen != drops_expected) fail($sformatf("%0d copies dropped, %0d changed", drops_seen,
                                                         drops_expected));
      end
      MODE_ORDER_BEFORE: begin
        // Three held frames [200, 400), [300, 500) and [350, 450), the middle
        // one held last, between the other two. The third differs from the
        // middle one, which arrived later and is dropped, and so must be
        // compared with the first as well. In flows of kind 0 the first
        // arrived first and the third, changed at 360, is dropped by it too;
        // in kind 1 the third arrived first and the other two, changed alike
        // at 360, are both dropped. In kind 2 the frames are [200, 500),
        // [250, 300) and [400, 450), held in that order, and the third,
        // changed at 420, overlaps only the first, which reaches past the
        // second: it is compared with the first and dropped.
        automatic int drops_expected = 0;
        make_flows(FLOWS, 2000, 0);
        foreach (flows[i]) begin
          add_segment(flows[i], 0, 0, 100);
          case (i % 3)
            0: begin
              flows[i].corrupt_hold[350] = 360;
              add_segment(flows[i], 0, 200, 200);
              add_segment(flows[i], 0, 350, 100);
              add_segment(flows[i], 0, 300, 200);
              drops_expected += 2;
            end
            1: begin
              flows[i].corrupt_hold[200] = 360;
              flows[i].corrupt_hold[300] = 360;
              add_segment(flows[i], 0, 350, 100);
              add_segment(flows[i], 0, 200, 200);
              add_segment(flows[i], 0, 300, 200);
              drops_expected += 2;
            end
            default: begin
              flows[i].corrupt_hold[400] = 420;
              add_segment(flows[i], 0, 200, 300);
              add_segment(flows[i], 0, 250, 50);
              add_segment(flows[i], 0, 400, 50);
              drops_expected += 1;
            end
          endcase
          add_segment(flows[i], 0, 100, 100);
          add_segment(flows[i], 0, 200, 1800);
          add_segment(flows[i], 1, 0, 2000);
        end
        run_engines();
        wait_drained();
        if (drop_count.exists(HOLD_UNCHECKED)) fail("a held frame refused as unchecked");
        if (drops_seen != drops_expected) fail($sformatf("%0d frames dropped, %0d expected",
                                                          drops_seen, drops_expected));
      end
      MODE_ORDER_DROP: begin
        // Three held frames held in sequence order, the middle one changed at
        // 350 and dropped by the first: [200, 400), [300, 500), [450, 600) in
        // even flows and [200, 500), [300, 400), [450, 600) in odd ones, where
        // the first is compared with the third as well. The dropped frame
        // reaches the lane after the first and before the third.
        // seg_order_many runs it on 60 flows from all engines at once, and
        // checks that slots wait to turn wide when WIDE_SLOTS are.
        make_flows(FLOWS, 2000, 0);
        foreach (flows[i]) begin
          flows[i].corrupt_hold[300] = 350;
          add_segment(flows[i], 0, 0, 100);
          add_segment(flows[i], 0, 200, (i % 2 == 0) ? 200 : 300);
          add_segment(flows[i], 0, 300, (i % 2 == 0) ? 200 : 100);
          add_segment(flows[i], 0, 450, 150);
          add_segment(flows[i], 0, 100, 100);
          add_segment(flows[i], 0, 200, 1800);
          add_segment(flows[i], 1, 0, 2000);
        end
        run_engines();
        wait_drained();
        if (drops_seen != FLOWS) fail($sformatf("%0d frames dropped, %0d expected", drops_seen,
                                                 FLOWS));
      end
      MODE_ORDER_RANDOM: begin
        // One run a flow of 3 to 12 held frames of 1 to 300 bytes, each
        // placed in front of the run or behind its last frame's start,
        // touching or overlapping it, so that their arrival order is random
        // against their sequence order, and about one in three changed at a
        // random byte. The model decides every comparison, drop and delivery;
        // changed bytes that the rules keep are scanned.
        make_flows(FLOWS, 4000, 0);
        foreach (flows[i]) begin
          automatic int first = 1000 + $urandom_range(200);
          automatic int last_start = first;
          automatic int reach = first + 1 + $urandom_range(299);
          automatic int frames_count = 3 + $urandom_range(9);
          add_segment(flows[i], 0, 0, 50);
          if ($urandom_range(2) == 0) flows[i].corrupt_hold[first] = first + $urandom_range(reach - first - 1);
          add_segment(flows[i], 0, first, reach - first);
          for (int k = 1; k < frames_count; k++) begin
            automatic int length = 1 + $urandom_range(299);
            automatic int start;
            if ($urandom_range(1) == 0 && first > 100 + length) begin
              // In front, reaching at least to the run's start
              start = first - length + $urandom_range(length < first - 100 ? length - 1 : 0);
              if (start >= first) start = first - 1;
              if (start + length < first) length = first - start;
              first = start;
            end else begin
              // Behind the last frame's start, touching the run
              start = last_start + $urandom_range(reach - last_start);
              if (start + length > 3900) continue;
              last_start = start;
            end
            if (start + length > reach) reach = start + length;
            if (!flows[i].corrupt_hold.exists(start) && $urandom_range(2) == 0) begin
              flows[i].corrupt_hold[start] = start + $urandom_range(length - 1);
            end
            add_segment(flows[i], 0, start, length);
          end
          add_segment(flows[i], 0, 50, first - 50);
          add_segment(flows[i], 0, first, 4000 - first);
          add_segment(flows[i], 1, 0, 4000);
        end
        run_engines();
        wait_drained();
        if (drop_count.exists(HOLD_UNCHECKED)) fail("a held frame refused as unchecked");
      end
      MODE_ORDER_WRAP: begin
        // A held frame, then 2^39 ns and a little later a second one that
        // overlaps it with a changed byte at 350 and must be dropped as the
        // later arrival: [200, 400) then [300, 500) in even flows, [300, 500)
        // then [200, 400) in front of it in odd ones.
        make_flows(FLOWS, 2000, 0);
        foreach (flows[i]) begin
          add_segment(flows[i], 0, 0, 100);
          add_segment(flows[i], 0, (i % 2 == 0) ? 200 : 300, 200);
        end
        run_engines();
        wait (held_count >= FLOWS);
        time_shift = (longint'(1) << 39) + 12345;
        foreach (flows[i]) begin
          automatic int second = (i % 2 == 0) ? 300 : 200;
          flows[i].corrupt_hold[second] = 350;
          add_segment(flows[i], 0, second, 200);
          add_segment(flows[i], 0, 100, 100);
          add_segment(flows[i], 0, 200, 1800);
          add_segment(flows[i], 1, 0, 2000);
        end
        wait_drained();
        if (drops_seen != FLOWS) fail($sformatf("%0d frames dropped, %0d expected", drops_seen,
                                                 FLOWS));
      end
      MODE_INSIDE_RUN: begin
        // Runs held above a scan point of 100, then a copy that starts inside
        // one of them, by the flow's kind:
        //   0, 1    [400, 500) in a run of three, exact, then changed at 450
        //   2, 3    [350, 450) in a run of three, equal, then changed at 420
        //   4       [420, 480) in a run of three
        //   5       [300, 400) in a run of three, changed at 310
        //   6       [850, 950) in a run of eight frames from 300 to 1100
        //   7, 8    [450, 750) in a run of three and over the run [700, 800),
        //           equal, then changed at 550
        //   9       [250, 750) in front of a run of three and over [700, 800)
        //   10, 11  [450, 550) in a run whose middle frame joined two runs,
        //           equal, then changed at 520
        //   12      [350, 450) in a run of three, then [380, 420) after it
        // A changed copy arrives after the frame it differs from and is dropped.
        // Each flow also holds [1500, 1600) as a run of its own.
        automatic int drops_expected = 0;
        automatic int runs_held = 0;
        automatic int all_held = 0;
        automatic int copies[INSIDE_KINDS][3] = '{
            '{400, 100, 0}, '{400, 100, 450}, '{350, 100, 0}, '{350, 100, 420}, '{420, 60, 0},
            '{300, 100, 310}, '{850, 100, 0}, '{450, 300, 0}, '{450, 300, 550}, '{250, 500, 0},
            '{450, 100, 0}, '{450, 100, 520}, '{350, 100, 0}};
        make_flows(FLOWS, 2000, 0);
        foreach (flows[i]) begin
          automatic int kind = i % INSIDE_KINDS;
          automatic int parts = (kind == 6) ? 8 : 3;
          add_segment(flows[i], 0, 0, 100);
          if (kind == 10 || kind == 11) begin
            add_segment(flows[i], 0, 300, 100);
            add_segment(flows[i], 0, 500, 100);
            add_segment(flows[i], 0, 400, 100);
          end else begin
            for (int part = 0; part < parts; part++) add_segment(flows[i], 0, 300 + 100 * part, 100);
          end
          if (kind >= 7 && kind <= 9) add_segment(flows[i], 0, 700, 100);
          runs_held += parts + ((kind >= 7 && kind <= 9) ? 1 : 0);
          all_held += parts + ((kind >= 7 && kind <= 9) ? 1 : 0) + ((kind == 12) ? 2 : 1) + 1;
        end
        run_engines();
        wait (held_count >= runs_held);
        foreach (flows[i]) begin
          automatic int kind = i % INSIDE_KINDS;
          if (copies[kind][2] != 0) begin
            flows[i].corrupt_hold[copies[kind][0]] = copies[kind][2];
            drops_expected++;
          end
          // Every other flow opens a run beside the copy, which must never
          // wait for a walk
          if (i % 2 == 0) add_segment(flows[i], 0, 1500, 100);
          add_segment(flows[i], 0, copies[kind][0], copies[kind][1]);
          if (kind == 12) add_segment(flows[i], 0, 380, 40);
          if (i % 2 == 1) add_segment(flows[i], 0, 1500, 100);
        end
        if (WALK_RESET) begin
          // Reset with holds in the walk queue, then traffic on new flows
`ifdef ROUTED_hd_seg_hold
          refuse_routed("the walk queue");
`else
          wait (u_dut.u_hold.u_walk.count > 1 && u_dut.u_hold.u_walk.state != 3'd0);
          $display("%s: reset with %0d holds waiting for a walk", TEST, u_dut.u_hold.u_walk.count);
`endif
          halted = 1'b1;
          rst_n <= 1'b0;
          wait (engines_busy == 0);
          wait_cycles(10);
          foreach (flows[i]) flows[i].gone = 1'b1;
          for (int e = 0; e < ENGINES; e++) begin
            hold_valid[e] <= 1'b0;
            flow_valid[e] <= 1'b0;
          end
          frames.delete();
          expected_ranges.delete();
          reading_chunks = 0;
          holders_in_use = 0;
          copy_lines = {};
          store_reset();
          poisoned.delete();
          halted = 1'b0;
          rst_n <= 1'b1;
          wait_cycles(4 * (1 << (HOLDER_BITS + 1)) + CHUNK_COUNT / 64 + 300);
          make_flows(FLOWS, STREAM, FLOWS);
          foreach (flows[i]) if (!flows[i].gone) cut_segments(flows[i], STREAM, ORDER, SEGMENT_MAX);
          run_engines();
          wait_drained();
          if (walks_seen == 0) fail("no hold walked its run");
        end else begin
          wait (held_count >= all_held);
          foreach (flows[i]) begin
            add_segment(flows[i], 0, 100, 200);
            add_segment(flows[i], 0, 600, 1400);
            add_segment(flows[i], 1, 0, 2000);
          end
          wait_drained();
          if (drop_count.exists(HOLD_UNCHECKED)) begin
            fail($sformatf("%0d copies inside a run refused as unchecked", drop_count[HOLD_UNCHECKED]));
          end
          $display("%s: %0d holds walked their run, %0d predecessors relinked, outcome %0d to %0d cycles after the first pass",
                   TEST, walks_seen, relinks_seen, walk_wait_min, walk_wait_max);
          // A burst fills the walk queue, and a hold refused for it or for the
          // share after its walk comes again and walks once more
          if (BURST) begin
            $display("%s: %0d holds refused while the walk queue was full", TEST, walk_refusals);
            if (walk_refusals == 0) fail("no hold refused for a full walk queue");
            if (walks_seen < FLOWS / INSIDE_KINDS * 13) fail("not every copy inside a run walked it");
            if (relinks_seen < FLOWS / INSIDE_KINDS * 3) fail("not every walk that met a linked frame relinked it");
          end else begin
            if (walks_seen != FLOWS / INSIDE_KINDS * 13) fail("not every copy inside a run walked it");
            if (relinks_seen != FLOWS / INSIDE_KINDS * 3) fail("not every walk that met a linked frame relinked it");
          end
          if (held_count != all_held) fail($sformatf("%0d segments held, %0d expected", held_count,
                                                     all_held));
          if (drops_seen != drops_expected) fail($sformatf("%0d copies dropped, %0d changed", drops_seen,
                                                           drops_expected));
        end
      end
      MODE_VICTIM: begin
        // Holders of 100, 120 and 20 chunks in frames of two chunks above a
        // hole, held in that order, so the first has the lowest holder
        // index. A watermark one chunk above the free count then needs one
        // victim, the holder of 120 chunks.
        automatic int frames_of[3] = '{50, 60, 10};
        automatic int held_total = 0;
        automatic int length = 1000 + 60 * FRAME2_PAYLOAD;
        make_flows(3, length, 0);
        run_engines();
        foreach (frames_of[i]) begin
          for (int k = 0; k < frames_of[i]; k++) add_segment(flows[i], 0, 1000 + k * FRAME2_PAYLOAD,
                                                             FRAME2_PAYLOAD);
          held_total += frames_of[i];
          wait (held_count >= held_total);
        end
        while (copy_lines.size() > 0) @(posedge clk);
        wait_cycles(200);
        foreach (flows[i]) if (model_chunks(flows[i]) != 2 * frames_of[i])
          fail($sformatf("flow %0d holds %0d chunks, %0d sent", i, model_chunks(flows[i]), 2 * frames_of[i]));
        watermark_now = int'(chunks_free) + 1;
        $display("%s: watermark %0d with %0d chunks free", TEST, watermark_now, chunks_free);
        for (int wait_count = 0; wait_count < 2000 && evicted_order.size() == 0; wait_count++) begin
          @(posedge clk);
        end
        if (evicted_order.size() == 0) fail("no eviction below the watermark");
        else if (evicted_order[0] != 1) fail($sformatf(
            "flow %0d of %0d chunks evicted where flow 1 holds %0d", evicted_order[0],
            2 * frames_of[evicted_order[0]], 2 * frames_of[1]));
        wait_drained();
        wait_cycles(500);
        if (evicted_order.size() != 1) fail($sformatf("%0d evictions for a deficit of one chunk",
                                                      evicted_order.size()));
        foreach (flows[i]) finish_flow(flows[i], length);
        wait_drained();
      end
      MODE_VICTIM_READ: begin
        // The victim of 120 chunks is read back by its own flow while its
        // task waits, and a second deficit then needs the holder of 100
        // chunks at once, because the first victim's chunks are free
        automatic int frames_of[3] = '{50, 60, 10};
        automatic int held_total = 0;
        automatic int length = 1000 + 60 * FRAME2_PAYLOAD;
        automatic longint raised;
        make_flows(3, length, 0);
        run_engines();
        foreach (frames_of[i]) begin
          for (int k = 0; k < frames_of[i]; k++) add_segment(flows[i], 0, 1000 + k * FRAME2_PAYLOAD,
                                                             FRAME2_PAYLOAD);
          held_total += frames_of[i];
          wait (held_count >= held_total);
        end
        while (copy_lines.size() > 0) @(posedge clk);
        wait_cycles(200);
        tasks_held = 1'b1;
        watermark_now = int'(chunks_free) + 1;
        wait (u_dut.evictions_active == 1);
        wait_cycles(200);
        finish_flow(flows[1], length);
        wait_drained();
        wait_cycles(500);
        if (u_dut.evictions_active != 1) fail($sformatf("%0d evictions in progress, 1 expected",
                                                        u_dut.evictions_active));
        watermark_now = int'(chunks_free) + 1;
        $display("%s: watermark %0d with %0d chunks free and the first task waiting", TEST,
                 watermark_now, chunks_free);
        raised = cycle;
        for (int wait_count = 0; wait_count < 2000 && u_dut.evictions_active < 2; wait_count++) begin
          @(posedge clk);
        end
        if (u_dut.evictions_active < 2) begin
          fail("no second victim while the first one's task waits with its chunks freed");
        end else begin
          $display("%s: second victim taken %0d cycles after the deficit", TEST, cycle - raised);
        end
        tasks_held = 1'b0;
        for (int wait_count = 0; wait_count < 5000 && evicted_order.size() < 2; wait_count++) begin
          @(posedge clk);
        end
        wait_drained();
        wait_cycles(500);
        if (evicted_order.size() != 2 || evicted_order[1] != 0) begin
          fail($sformatf("%0d eviction tasks, the second of flow %0d, where flow 0 is the second victim",
                         evicted_order.size(), (evicted_order.size() > 1) ? evicted_order[1] : -1));
        end
        foreach (flows[i]) finish_flow(flows[i], length);
        wait_drained();
      end
      MODE_TASK_HOLD: begin
        // Victims of 120 and 100 chunks take tags 0 and 1, and only the
        // first task is taken. Once that eviction has ended, the holder of
        // 20 chunks becomes the victim of tag 0 while the task of tag 1
        // still waits, and that offer must not change.
        automatic int frames_of[3] = '{60, 50, 10};
        automatic int held_total = 0;
        automatic int length = 1000 + 60 * FRAME2_PAYLOAD;
        make_flows(3, length, 0);
        run_engines();
        foreach (frames_of[i]) begin
          for (int k = 0; k < frames_of[i]; k++) add_segment(flows[i], 0, 1000 + k * FRAME2_PAYLOAD,
                                                             FRAME2_PAYLOAD);
          held_total += frames_of[i];
          wait (held_count >= held_total);
        end
        while (copy_lines.size() > 0) @(posedge clk);
        wait_cycles(200);
        tasks_left = 1;
        watermark_now = int'(chunks_free) + 2 * frames_of[0] + 1;
        for (int wait_count = 0; wait_count < 2000 && u_dut.evictions_active < 2; wait_count++) begin
          @(posedge clk);
        end
        if (u_dut.evictions_active < 2) fail("no second victim for a deficit beyond the first");
        wait (evicted_order.size() == 1);
        wait_drained();
        wait_cycles(500);
        if (u_dut.evictions_active != 1) fail($sformatf("%0d evictions in progress, 1 expected",
                                                        u_dut.evictions_active));
        if (!slot_task.valid) fail("the second victim's task is not on offer");
        // The waiting victim's chunks already count as free
        watermark_now = int'(chunks_free) + 2 * frames_of[1] + frames_of[2];
        $display("%s: watermark %0d with %0d chunks free and the task of tag %0d waiting", TEST,
                 watermark_now, chunks_free, slot_task.req.tag);
        for (int wait_count = 0; wait_count < 2000 && u_dut.evictions_active < 2; wait_count++) begin
          @(posedge clk);
        end
        if (u_dut.evictions_active < 2) fail("no third victim while the second one's task waits");
        wait_cycles(200);
        tasks_left = -1;
        for (int wait_count = 0; wait_count < 5000 && evicted_order.size() < 3; wait_count++) begin
          @(posedge clk);
        end
        wait_drained();
        wait_cycles(500);
        if (evicted_order.size() != 3 || evicted_order[0] != 0 || evicted_order[1] != 1 ||
            evicted_order[2] != 2) begin
          fail($sformatf("%0d eviction tasks taken, not those of flows 0, 1 and 2 in that order",
                         evicted_order.size()));
        end
        foreach (flows[i]) finish_flow(flows[i], length);
        wait_drained();
      end
      MODE_SLOT_NOTE: begin
        // Holders whose holds came without a slot: the first gets its note
        // before it is chosen, the second is chosen before its note and
        // must wait for it, and the third is read back by its own flow
        // while it waits. Each must end without a record of reason 5.
        automatic int frames_of[5] = '{60, 50, 10, 70, 80};
        automatic int held_total = 0;
        automatic int length = 1000 + 80 * FRAME2_PAYLOAD;
        automatic longint events_before;
        make_flows(5, length, 0);
        flows[0].slotless = 1'b1;
        flows[3].slotless = 1'b1;
        flows[4].slotless = 1'b1;
        run_engines();
        for (int i = 0; i < 3; i++) begin
          for (int k = 0; k < frames_of[i]; k++) add_segment(flows[i], 0, 1000 + k * FRAME2_PAYLOAD,
                                                             FRAME2_PAYLOAD);
          held_total += frames_of[i];
          wait (held_count >= held_total);
        end
        while (copy_lines.size() > 0) @(posedge clk);
        wait_cycles(200);
        send_note(flows[0]);
        wait_cycles(50);
        watermark_now = int'(chunks_free) + 1;
        for (int wait_count = 0; wait_count < 2000 && evicted_order.size() == 0; wait_count++) begin
          @(posedge clk);
        end
        wait_drained();
        wait_cycles(500);
        watermark_now = 0;
        if (evicted_order.size() != 1 || evicted_order[0] != 0) begin
          fail($sformatf("%0d eviction tasks where the noted holder of flow 0 should have one",
                         evicted_order.size()));
        end else if (last_reason != 2) begin
          fail($sformatf("noted holder evicted with reason %0d", last_reason));
        end

        for (int k = 0; k < frames_of[3]; k++) add_segment(flows[3], 0, 1000 + k * FRAME2_PAYLOAD,
                                                           FRAME2_PAYLOAD);
        held_total += frames_of[3];
        wait (held_count >= held_total);
        while (copy_lines.size() > 0) @(posedge clk);
        wait_cycles(200);
        events_before = events_seen;
        watermark_now = int'(chunks_free) + 1;
        wait (u_dut.evictions_active == 1);
        wait_cycles(1000);
        if (evicted_order.size() != 1 || events_seen != events_before) begin
          fail($sformatf("victim without a slot gave %0d tasks and %0d records before its note",
                         evicted_order.size() - 1, events_seen - events_before));
        end
        send_note(flows[3]);
        for (int wait_count = 0; wait_count < 2000 && evicted_order.size() < 2; wait_count++) begin
          @(posedge clk);
        end
        wait_drained();
        wait_cycles(500);
        watermark_now = 0;
        if (evicted_order.size() != 2 || evicted_order[1] != 3) begin
          fail("no task for the victim of flow 3 after its note");
        end else if (last_reason != 2) begin
          fail($sformatf("victim noted after its mark evicted with reason %0d", last_reason));
        end

        for (int k = 0; k < frames_of[4]; k++) add_segment(flows[4], 0, 1000 + k * FRAME2_PAYLOAD,
                                                           FRAME2_PAYLOAD);
        held_total += frames_of[4];
        wait (held_count >= held_total);
        while (copy_lines.size() > 0) @(posedge clk);
        wait_cycles(200);
        events_before = events_seen;
        watermark_now = int'(chunks_free) + 1;
        wait (u_dut.evictions_active == 1);
        wait_cycles(500);
        finish_flow(flows[4], length);
        wait_drained();
        wait_cycles(500);
        if (u_dut.evictions_active != 0) fail($sformatf("%0d evictions in progress after the waiting victim was read back",
                                                        u_dut.evictions_active));
        if (evicted_order.size() != 2 || events_seen != events_before) begin
          fail($sformatf("victim read back while waiting for its slot gave %0d tasks and %0d records",
                         evicted_order.size() - 2, events_seen - events_before));
        end
        watermark_now = 0;
        foreach (flows[i]) finish_flow(flows[i], length);
        wait_drained();
      end
      MODE_DEFICIT: begin
        // Twenty-four holders of eight chunks, then a watermark 92 chunks
        // above the free count, which needs twelve victims
        automatic int length = 1000 + 4 * FRAME2_PAYLOAD;
        automatic longint raised;
        make_flows(24, length, 0);
        foreach (flows[i]) begin
          for (int k = 0; k < 4; k++) add_segment(flows[i], 0, 1000 + k * FRAME2_PAYLOAD, FRAME2_PAYLOAD);
        end
        run_engines();
        wait (held_count >= 4 * 24);
        while (copy_lines.size() > 0) @(posedge clk);
        wait_cycles(200);
        watermark_now = int'(chunks_free) + 92;
        raised = cycle;
        for (int wait_count = 0; wait_count < 2000 && evicted_order.size() < 12; wait_count++) begin
          @(posedge clk);
        end
        $display("%s: %0d eviction tasks %0d cycles after the deficit", TEST, evicted_order.size(),
                 cycle - raised);
        if (evicted_order.size() < 12) begin
          fail($sformatf("%0d of 12 eviction tasks in 2000 cycles", evicted_order.size()));
        end else if (cycle - raised > DEFICIT_CYCLES) begin
          fail($sformatf("twelve eviction tasks after %0d cycles, limit %0d", cycle - raised,
                         DEFICIT_CYCLES));
        end
        wait_drained();
        wait_cycles(500);
        if (evicted_order.size() != 12) fail($sformatf("%0d evictions for twelve victims' deficit",
                                                       evicted_order.size()));
        foreach (flows[i]) finish_flow(flows[i], length);
        wait_drained();
      end
      MODE_COMPARE_RESET: begin
        // Reset while a comparison is in flight, then traffic on new flows
        automatic int run_end = 1100 + HELD_FRAMES * HELD_LENGTH;
        make_flows(FLOWS, run_end + 600, 0);
        foreach (flows[i]) begin
          add_segment(flows[i], 0, 0, 1000);
          for (int k = 0; k < HELD_FRAMES; k++) add_segment(flows[i], 0, 1100 + k * HELD_LENGTH, HELD_LENGTH);
        end
        run_engines();
        wait (held_count >= FLOWS * HELD_FRAMES);
        foreach (flows[i]) add_segment(flows[i], 0, 1000, run_end - 1000);
`ifdef ROUTED_hd_seg_readback
        refuse_routed("the compare state");
`else
        wait (u_dut.u_readback.u_cmp.state != 3'd0 && compares_seen > 2);
        $display("%s: reset with %0d frames compared, compare state %0d", TEST, compares_seen,
                 u_dut.u_readback.u_cmp.state);
`endif
        halted = 1'b1;
        rst_n <= 1'b0;
        wait (engines_busy == 0);
        wait_cycles(10);
        foreach (flows[i]) flows[i].gone = 1'b1;
        for (int e = 0; e < ENGINES; e++) begin
          hold_valid[e] <= 1'b0;
          flow_valid[e] <= 1'b0;
        end
        frames.delete();
        expected_ranges.delete();
        reading_chunks = 0;
        holders_in_use = 0;
        copy_lines = {};
        store_reset();
        poisoned.delete();
        halted = 1'b0;
        rst_n <= 1'b1;
        wait_cycles(4 * (1 << (HOLDER_BITS + 1)) + CHUNK_COUNT / 64 + 300);
        make_flows(FLOWS, STREAM, FLOWS);
        foreach (flows[i]) if (!flows[i].gone) cut_segments(flows[i], STREAM, ORDER, SEGMENT_MAX);
        run_engines();
        wait_drained();
      end
      MODE_RESET: begin
        // Traffic, a reset with segments held, then traffic on new flows
        make_flows(FLOWS, STREAM, 0);
        foreach (flows[i]) cut_segments(flows[i], STREAM, ORDER, SEGMENT_MAX);
        run_engines();
        wait (frames.size() >= 3 * FLOWS);
        stop_engines = 1'b1;
        wait (engines_busy == 0);
        @(posedge clk);
        wait_cycles(5);
        if (frames.size() == 0) fail("no segment held when the reset came");
        $display("%s: reset with %0d frames held and %0d copies behind", TEST, frames.size(),
                 copy_lines.size());
        rst_n <= 1'b0;
        wait_cycles(10);
        foreach (flows[i]) flows[i].gone = 1'b1;
        frames.delete();
        expected_ranges.delete();
        reading_chunks = 0;
        holders_in_use = 0;
        store_reset();
        poisoned.delete();
        rst_n <= 1'b1;
        // A hold in the first cycle after reset is taken
        begin
          automatic hd_hold_req_t request = '0;
          hold_req[0] <= request;
          hold_valid[0] <= 1'b1;
          @(posedge clk);
          if (!hold_ready[0]) fail("no hold taken in the first cycle after reset");
          hold_valid[0] <= 1'b0;
          do @(posedge clk); while (!hold_rsp_valid[0]);
          if (hold_rsp[0].status == HOLD_HELD) fail("a hold held during the reset sweep");
        end
        wait_cycles(4 * (1 << (HOLDER_BITS + 1)) + CHUNK_COUNT / 64 + 300);
        make_flows(FLOWS, STREAM, FLOWS);
        foreach (flows[i]) if (!flows[i].gone) cut_segments(flows[i], STREAM, ORDER, SEGMENT_MAX);
        run_engines();
        wait_drained();
      end
      MODE_COPY_AGE: begin
        // Flow 0 holds [200, 300) while the other flows hold and read back
        // 20-byte frames in pairs until 32,800 more copies have ended, which
        // passes half the range of a 16-bit copy count, then fills its hole.
        // The held frame must still be read back.
        automatic int pairs = (COPY_AGE_COPIES + FLOWS - 2) / (FLOWS - 1);
        automatic int length = 40 * pairs;
        automatic longint held_first;
        make_flows(FLOWS, length, 0);
        add_segment(flows[0], 0, 200, 100);
        run_engines();
        wait (held_count >= 1);
        held_first = held_count;
        for (int i = 1; i < FLOWS; i++) begin
          for (int pair = 0; pair < pairs; pair++) begin
            add_segment(flows[i], 0, 40 * pair + 20, 20);
            add_segment(flows[i], 0, 40 * pair, 20);
          end
          add_segment(flows[i], 1, 0, length);
        end
        wait_drained();
        if (held_count - held_first < COPY_AGE_COPIES) begin
          fail($sformatf("%0d frames held behind the first, %0d wanted", held_count - held_first,
                         COPY_AGE_COPIES));
        end
        add_segment(flows[0], 0, 0, 200);
        add_segment(flows[0], 0, 300, length - 300);
        add_segment(flows[0], 1, 0, length);
        wait_drained();
      end
      MODE_RUN_LIMIT: begin
        // One run from 1 to 1 + 2^20 above a hole at 0, its last frame one
        // byte at 2^20 - 1 into it, then a byte past it that the 1 MB limit
        // refuses, then the hole filled: the whole run read back in order.
        // The model checks every outcome, the held last byte among them.
        make_flows(FLOWS, STREAM, 0);
        foreach (flows[i]) begin
          for (int at = 1; at < RUN_LIMIT; at += 1460) begin
            add_segment(flows[i], 0, at, (at + 1460 <= RUN_LIMIT) ? 1460 : RUN_LIMIT - at);
          end
          add_segment(flows[i], 0, RUN_LIMIT, 1);
          add_segment(flows[i], 0, RUN_LIMIT + 1, 1);
        end
        // A refused hold is sent again, so the hole is added once the
        // refusal has come
        run_engines();
        wait (drop_count.exists(HOLD_BYTES));
        foreach (flows[i]) begin
          add_segment(flows[i], 0, 0, 1);
          add_segment(flows[i], 0, RUN_LIMIT + 1, STREAM - RUN_LIMIT - 1);
          add_segment(flows[i], 1, 0, STREAM);
        end
        wait_drained();
      end
      default: begin
        make_flows(FLOWS, STREAM, 0);
        foreach (flows[i]) cut_segments(flows[i], STREAM, ORDER, SEGMENT_MAX);
        run_engines();
        wait_drained();
      end
    endcase

    stop_engines = 1'b1;
    if (peak_evictions < MIN_EVICTIONS) fail($sformatf("at most %0d evictions ran at once, %0d wanted",
                                                       peak_evictions, MIN_EVICTIONS));
    if (peak_compares < MIN_COMPARES) fail($sformatf("at most %0d compares waited at once, %0d wanted",
                                                     peak_compares, MIN_COMPARES));
    if (READBACK_INNER && MODE != MODE_COMPARE_RESET && compares_seen != compares_expected) begin
      fail($sformatf("%0d frames compared, model %0d", compares_seen, compares_expected));
    end
    if (READBACK_INNER && MODE != MODE_COMPARE_RESET && !PAIR_RESET &&
        pair_compares_seen != pair_compares_expected) begin
      fail($sformatf("%0d held pairs compared, model %0d", pair_compares_seen, pair_compares_expected));
    end
    release_all();
    check_streams();
    check_idle();
    if (MODE != MODE_COMPARE_RESET && !PAIR_RESET && conflict_counts != conflicts_seen + drops_seen) begin
      fail($sformatf("%0d conflicts counted, %0d answered and %0d held frames dropped",
                     conflict_counts, conflicts_seen, drops_seen));
    end
    if (BURST) begin
      longint refused = 0;
      foreach (drop_count[status]) if (status != HOLD_HELD && status != HOLD_UNCHECKED)
        refused += drop_count[status];
      $display("%s: %0d holds in %0d cycles, %0d per 1,000 cycles, latency mean %0d max %0d (limit %0d)",
               TEST, holds_sent, burst_last - burst_first,
               holds_sent * 1000 / (burst_last - burst_first + 1),
               hold_latency_total / (holds_sent > 0 ? holds_sent : 1), hold_latency_max,
               HOLD_LATENCY_LIMIT);
      if (hold_latency_max > HOLD_LATENCY_LIMIT) fail($sformatf(
          "a hold waited %0d cycles for its outcome, limit %0d", hold_latency_max,
          HOLD_LATENCY_LIMIT));
      if (!drop_count.exists(HOLD_SHARE)) fail("no hold refused for the write share");
      if (held_drop_counts != refused) fail($sformatf("%0d held drops counted, %0d refused",
                                                      held_drop_counts, refused));
    end
    report();
    if (errors == 0) $display("RESULT: PASS %s", TEST);
    else $display("RESULT: FAIL %s %0d errors", TEST, errors);
    $finish;
  end

endmodule
