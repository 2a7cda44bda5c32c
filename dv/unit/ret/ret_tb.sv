// =============================================================================
// ret_tb.sv: retained store testbench with its own reference
// =============================================================================

// Each engine driver owns CELLS flows and keeps one request in flight. The
// reference keeps every span's bytes and expected fields; the HBM model's
// page tables and pages are decoded and checked against it after every
// response. Page numbers are not predicted, only checked for validity and
// uniqueness. Allocator levels are compared with the reference's live pages.
module ret_tb
  import hd_pkg::*;
  import hd_ret_pkg::*;
#(
    parameter string TEST         = "ret_random",
    parameter int    ENGINE_COUNT = 4,
    parameter int    CELLS        = 4,
    parameter int    PAGE_BITS    = 10,
    parameter int    LIMIT        = 1024,
    parameter int    WINDOW       = 16,
    parameter int    REQUESTS     = 400,
    parameter int    MAX_LENGTH   = 3000,
    parameter int    ACK_PCT      = 20,
    parameter int    COMPARE_PCT  = 25,
    parameter int    RELEASE_PCT  = 4,
    parameter int    AGE_PCT      = 0,
    parameter int    DIFFER_PCT   = 20,
    parameter int    ERROR_PCT    = 0,
    parameter int    ENTRY_PCT    = 0,
    parameter int    MEM_LATENCY  = 40,
    parameter bit    RESET_MID    = 1'b0,
    parameter bit    CLEAR_MID    = 1'b0,
    parameter bit    BURST        = 1'b0,
    parameter int    FREED        = 4,
    parameter int    UNDO_PCT     = 0,
    parameter int    LOSE_PCT     = 0,
    parameter int    MAX_CYCLES   = 2000000
);

  localparam int REPORT_LIMIT = 20;
  localparam int FLOWS = ENGINE_COUNT * CELLS;

  typedef byte unsigned bytes_t[$];

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;

  always #1 clk = !clk;

  int     errors = 0;
  longint now = 0;

  always @(posedge clk) now++;

  task automatic fail(string message);
    errors++;
    if (errors <= REPORT_LIMIT) $display("ERROR %0t: %s", $time, message);
  endtask

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  hd_ret_req_if req_port[ENGINE_COUNT] ();
  hd_ret_age_if age_port ();
  hd_frame_rd_if frame_rd ();
  hd_mem_if ret_mem ();
  hd_mem_if seg_mem ();
  hd_mem_if hbm ();
  hd_event_if events ();

  logic         [  HBM_ADDR_W-1:0] retain_base = 40'h01_0000_0000;
  logic         [    RET_PAGE_W:0] retain_pages = (RET_PAGE_W + 1)'(LIMIT);
  logic         [RET_WINDOW_W-1:0] retain_window = RET_WINDOW_W'(WINDOW);
  logic                            dut_ready;
  hd_ret_stat_t                    stats;

  hd_ret #(
      .ENGINE_COUNT(ENGINE_COUNT),
      .PAGE_BITS   (PAGE_BITS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .req          (req_port),
      .age          (age_port),
      .frame_rd     (frame_rd),
      .mem          (ret_mem),
      .events       (events),
      .retain_base  (retain_base),
      .retain_pages (retain_pages),
      .retain_window(retain_window),
      .time_ns      (64'(now)),
      .ready        (dut_ready),
      .stats        (stats)
  );

  hd_ret_mem u_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .seg  (seg_mem),
      .ret  (ret_mem),
      .mem  (hbm)
  );

  // ---------------------------------------------------------------------------
  // HBM model
  // ---------------------------------------------------------------------------

  typedef struct {
    longint      due;
    hd_mem_rsp_t rsp;
  } pending_t;

  logic [LINE_W-1:0] memory[longint];
  bit poisoned[longint];
  pending_t pending[$];
  longint reads = 0;
  longint writes = 0;
  longint data_base_line;
  longint table_base_line;

  function automatic logic [LINE_W-1:0] line_of(longint line);
    if (memory.exists(line)) return memory[line];
    return '0;
  endfunction

  function automatic byte unsigned byte_at(longint line, int index);
    logic [LINE_W-1:0] data = line_of(line);
    return data[8*index+:8];
  endfunction

  initial hbm.req_ready = 1'b0;
  initial hbm.rsp_valid = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      hbm.req_ready <= 1'b0;
      hbm.rsp_valid <= 1'b0;
      pending.delete();
    end else begin
      if (hbm.req_valid && hbm.req_ready) begin
        pending_t entry;
        entry.rsp = '0;
        entry.rsp.write = hbm.req.write;
        entry.rsp.tag = hbm.req.tag;
        entry.rsp.last = 1'b1;
        entry.due = now + $urandom_range(MEM_LATENCY, MEM_LATENCY / 4 + 1);
        if (hbm.req.write) begin
          logic [LINE_W-1:0] data;
          data = line_of(hbm.req.line);
          writes++;
          for (int lane = 0; lane < LINE_BYTES; lane++) begin
            if (hbm.req.strobe[lane]) data[8*lane+:8] = hbm.req.data[8*lane+:8];
          end
          memory[hbm.req.line] = data;
          poisoned.delete(hbm.req.line);
        end else begin
          if (hbm.req.lines_minus_one != 0) fail("read of more than one line");
          if (hbm.req.tag[TAG_W-1]) reads++;
          entry.rsp.data  = line_of(hbm.req.line);
          entry.rsp.error = poisoned.exists(hbm.req.line);
        end
        pending.push_back(entry);
      end
      hbm.req_ready <= BURST || $urandom_range(99) < 85;

      // One response a cycle, any due one, so reads return out of order
      hbm.rsp_valid <= 1'b0;
      if (!hbm.rsp_valid || hbm.rsp_ready) begin
        int pick;
        pick = -1;
        foreach (pending[index]) begin
          if (pending[index].due <= now && (pick < 0 || $urandom_range(1))) pick = index;
        end
        if (pick >= 0) begin
          hbm.rsp_valid <= 1'b1;
          hbm.rsp <= pending[pick].rsp;
          pending.delete(pick);
        end
      end
    end
  end

  // A few reads from the segment side, to see the shared port steer them
  int seg_sent = 0;
  bit seg_stop = 1'b0;
  int seg_back = 0;

  initial seg_mem.req_valid = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      seg_mem.req_valid <= 1'b0;
      seg_mem.rsp_ready <= 1'b1;
    end else begin
      if (seg_mem.req_valid && seg_mem.req_ready) seg_sent++;
      if (seg_mem.rsp_valid) begin
        seg_back++;
        if (seg_mem.rsp.tag[TAG_W-1]) fail("segment response with the retained-store tag");
      end
      if (!seg_mem.req_valid || seg_mem.req_ready) begin
        seg_mem.req_valid <= !seg_stop && $urandom_range(99) < 3;
        seg_mem.req <= '{
            write: 1'b0,
            line: HBM_LINE_ADDR_W'($urandom_range(4095)),
            lines_minus_one: 2'd0,
            tag: TAG_W'($urandom_range(31)),
            group_last: 1'b1,
            strobe: '0,
            data: '0
        };
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frame store model
  // ---------------------------------------------------------------------------

  bytes_t frame_bytes[int];
  int frame_pages[int][$];
  logic [PAGE_W-1:0] next_page[PAGES];
  int page_cursor = 0;
  int page_owner[PAGES];

  typedef struct {
    longint due;
    int     handle;
    int     page_number;
    int     beat;
    int     page;
  } beat_read_t;

  beat_read_t beat_reads[$];
  longint last_beat_due = 0;

  // Pages are handed out in turn; a frame lives for one request only
  function automatic int store_frame(bytes_t bytes);
    int pages = (bytes.size() + PAGE_BYTES - 1) / PAGE_BYTES;
    int handle = page_cursor;
    if (pages == 0) pages = 1;
    frame_pages[handle] = {};
    for (int page = 0; page < pages; page++) begin
      frame_pages[handle].push_back(page_cursor);
      page_owner[page_cursor] = handle;
      page_cursor = (page_cursor + 1) % PAGES;
    end
    for (int page = 0; page + 1 < pages; page++) begin
      next_page[frame_pages[handle][page]] = PAGE_W'(frame_pages[handle][page+1]);
    end
    frame_bytes[handle] = bytes;
    return handle;
  endfunction

  initial begin
    frame_rd.req_ready = 1'b0;
    frame_rd.rsp_valid = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_rd.req_ready <= 1'b0;
      frame_rd.rsp_valid <= 1'b0;
      beat_reads.delete();
    end else begin
      if (frame_rd.req_valid && frame_rd.req_ready) begin
        beat_read_t read;
        read.page = int'(frame_rd.req_page);
        read.handle = page_owner[read.page];
        read.page_number = -1;
        foreach (frame_pages[read.handle][index]) begin
          if (frame_pages[read.handle][index] == read.page) read.page_number = index;
        end
        if (read.page_number < 0)
          fail($sformatf("frame read of page %0d outside its frame", read.page));
        read.beat = int'(frame_rd.req_beat);
        read.due  = now + $urandom_range(5, 1);
        if (read.due <= last_beat_due) read.due = last_beat_due + 1;
        last_beat_due = read.due;
        beat_reads.push_back(read);
      end
      frame_rd.req_ready <= BURST || $urandom_range(99) < 85;
      frame_rd.rsp_valid <= 1'b0;
      if (beat_reads.size() != 0 && beat_reads[0].due <= now) begin
        beat_read_t read;
        logic [DATA_W-1:0] data;
        int first;
        read  = beat_reads.pop_front();
        data  = '0;
        first = read.page_number * PAGE_BYTES + read.beat * BEAT_BYTES;
        for (int lane = 0; lane < BEAT_BYTES; lane++) begin
          if (first + lane < frame_bytes[read.handle].size()) begin
            data[8*lane+:8] = frame_bytes[read.handle][first+lane];
          end
        end
        frame_rd.rsp_valid <= 1'b1;
        frame_rd.rsp_data <= data;
        frame_rd.rsp_next_page <= next_page[read.page];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request ports
  // ---------------------------------------------------------------------------

  hd_ret_req_t req_port_drive[ENGINE_COUNT];
  bit          req_port_valid[ENGINE_COUNT];
  int          accepted      [ENGINE_COUNT];
  hd_ret_rsp_t responses     [ENGINE_COUNT] [$];

  for (genvar engine = 0; engine < ENGINE_COUNT; engine++) begin : g_drive
    assign req_port[engine].req_valid = req_port_valid[engine] && rst_n;
    assign req_port[engine].req = req_port_drive[engine];

    initial accepted[engine] = 0;

    always @(posedge clk) begin
      if (req_port[engine].req_valid && req_port[engine].req_ready) begin
        accepted[engine] <= accepted[engine] + 1;
      end
      if (req_port[engine].rsp_valid) begin
        if (!rst_n) fail($sformatf("engine %0d: response during reset", engine));
        else responses[engine].push_back(req_port[engine].rsp);
      end
    end
  end

  // Counter pulses
  int stat_window = 0;
  int stat_full = 0;
  int stat_busy = 0;
  int stat_conflict = 0;
  int stat_release = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      stat_window   <= stat_window + int'(stats.window_drop);
      stat_full     <= stat_full + int'(stats.full_drop);
      stat_busy     <= stat_busy + int'(stats.busy_drop);
      stat_conflict <= stat_conflict + int'(stats.conflict);
      stat_release  <= stat_release + int'(stats.release_event);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------

  typedef struct {
    hd_ret_span_t span;
    byte unsigned data[int unsigned];
  } flow_t;

  flow_t flows[FLOWS];
  int    live_pages = 0;
  int    live_retainers = 0;
  int    leaked_pages = 0;
  int    undo_count[4];
  int    released_events = 0;
  int    expected_events = 0;
  hd_ret_age_t aged_expect[$];

  function automatic int unsigned ack_of(hd_ret_span_t span);
    return span.scan_point - span.ack_distance;
  endfunction

  // Pages touched by a non-empty span
  function automatic int span_pages(hd_ret_span_t span);
    if (span.retainer == 0 || span.ack_distance == 0) return 0;
    return ((span.scan_point - 1) >> 12) - (ack_of(span) >> 12) + 1;
  endfunction

  function automatic int entry_page(int retainer, int unsigned index, output bit valid);
    longint line = table_base_line + 16 * retainer + (index % 256) / 16;
    logic [LINE_W-1:0] data = line_of(line);
    logic [31:0] word = data[32*((index%256)%16)+:32];
    valid = word[ENTRY_VALID];
    return int'(word[RET_PAGE_W-1:0]);
  endfunction

  // The scan page comes from the span, because its entry is written only
  // when an append moves the scan point past it
  function automatic int span_page(hd_ret_span_t span, int unsigned index, output bit valid);
    if (span.scan_page != 0 && index % 256 == ((span.scan_point - 1) >> 12) % 256) begin
      valid = 1'b1;
      return int'(span.scan_page);
    end
    return entry_page(span.retainer, index, valid);
  endfunction

  // Decodes the span through the page table and compares every byte
  // Short of a full check, the first 256 and the last 6,000 bytes are read
  task automatic check_span(int flow, bit full = 1'b0);
    hd_ret_span_t span = flows[flow].span;
    int unsigned ack = ack_of(span);
    int bad = 0;
    if (span.retainer == 0) return;
    for (int unsigned seq = ack; seq != span.scan_point; seq++) begin
      bit valid;
      int page;
      byte unsigned value;
      if (!full && seq - ack >= 256 && span.scan_point - seq > 6000) continue;
      page = span_page(span, seq >> 12, valid);
      if (!valid || page == 0 || page >= LIMIT) begin
        fail($sformatf("flow %0d: no valid entry for seq %0h (page %0d)", flow, seq, page));
        return;
      end
      value = byte_at(data_base_line + 64 * page + (seq % 4096) / 64, seq % 64);
      if (value != flows[flow].data[seq] && bad++ < 3) begin
        fail($sformatf(
             "flow %0d: retained byte at %0h is %02h, expected %02h",
             flow,
             seq,
             value,
             flows[flow].data[seq]
             ));
      end
    end
  endtask

  // No page or retainer is held by two spans
  task automatic check_unique();
    int owner[int];
    int retainer_owner[int];
    foreach (flows[flow]) begin
      hd_ret_span_t span = flows[flow].span;
      if (span.retainer == 0) continue;
      if (retainer_owner.exists(span.retainer)) begin
        fail($sformatf(
             "retainer %0d held by flows %0d and %0d",
             span.retainer,
             retainer_owner[span.retainer],
             flow
             ));
      end
      retainer_owner[span.retainer] = flow;
      for (
          int unsigned index = ack_of(span) >> 12;
          index != ((span.scan_point - 1) >> 12) + 1;
          index++
      ) begin
        bit valid;
        int page = span_page(span, index, valid);
        if (owner.exists(page)) begin
          fail($sformatf("page %0d held by flows %0d and %0d", page, owner[page], flow));
        end
        owner[page] = flow;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Engine drivers
  // ---------------------------------------------------------------------------

  int requests_done = 0;
  int outcome_count[8];
  int drivers_done = 0;

  function automatic bytes_t random_bytes(int count);
    bytes_t bytes;
    for (int index = 0; index < count; index++) bytes.push_back(8'($urandom()));
    return bytes;
  endfunction

  // Requests are driven at the falling edge; handshakes and responses are
  // seen by the monitor at the rising edge
  task automatic send(int engine, hd_ret_req_t request, output hd_ret_rsp_t response);
    int start = accepted[engine];
    @(negedge clk);
    req_port_drive[engine] = request;
    req_port_valid[engine] = 1'b1;
    while (accepted[engine] == start) @(negedge clk);
    req_port_valid[engine] = 1'b0;
    while (responses[engine].size() == 0) @(negedge clk);
    response = responses[engine].pop_front();
    if (response.cell_index != request.cell_index) begin
      fail($sformatf(
           "engine %0d: response for cell_number %0d, asked by cell_number %0d",
           engine,
           response.cell_index,
           request.cell_index
           ));
    end
  endtask


  task automatic append(int engine, int cell_number, int length, output hd_ret_outcome_e outcome);
    int flow = engine * CELLS + cell_number;
    hd_ret_span_t span = flows[flow].span;
    int offset = $urandom_range(120, 40);
    bytes_t frame = random_bytes(offset + length);
    hd_ret_req_t request;
    hd_ret_rsp_t response;
    int unsigned ack = (span.retainer == 0) ? span.scan_point : ack_of(span);
    int touched = ((span.scan_point + length - 1) >> 12) - (ack >> 12) + 1;
    int expected_pages = span_pages(span);
    request = '0;
    request.cell_index = CELL_W'(cell_number);
    request.op = RET_APPEND;
    request.span = span;
    request.seq = span.scan_point;
    request.length = LEN_W'(length);
    request.handle = HANDLE_W'(store_frame(frame));
    request.offset = LEN_W'(offset);
    send(engine, request, response);
    outcome = response.outcome;
    outcome_count[outcome]++;
    if (length != 0 && touched > (WINDOW == 0 ? 1 : WINDOW)) begin
      if (response.outcome != RET_WINDOW) begin
        fail($sformatf(
             "flow %0d: %0d pages touched, outcome %s, expected WINDOW",
             flow,
             touched,
             response.outcome.name()
             ));
      end
      return;
    end
    if (response.outcome == RET_FULL) begin
      if (LIMIT - 1 - live_pages > 16 + 5 && live_retainers < LIMIT - 17) begin
        fail($sformatf("flow %0d: FULL with %0d of %0d pages live", flow, live_pages, LIMIT));
      end
      return;
    end
    if (response.outcome != RET_DONE) begin
      fail($sformatf("flow %0d: append outcome %s", flow, response.outcome.name()));
      return;
    end
    if (length == 0) return;
    if (response.retainer == 0 || response.scan_page == 0) begin
      fail(
          $sformatf(
          "flow %0d: append left retainer %0d page %0d", flow, response.retainer, response.scan_page
          ));
    end
    if (span.retainer != 0 && response.retainer != span.retainer) begin
      fail($sformatf(
           "flow %0d: retainer changed from %0d to %0d", flow, span.retainer, response.retainer));
    end
    if (response.ack_distance != span.ack_distance + length) begin
      fail($sformatf(
           "flow %0d: distance %0d, expected %0d",
           flow,
           response.ack_distance,
           span.ack_distance + length
           ));
    end
    if (span.retainer == 0) live_retainers++;
    for (int index = 0; index < length; index++) begin
      flows[flow].data[span.scan_point+index] = frame[offset+index];
    end
    flows[flow].span.retainer = response.retainer;
    flows[flow].span.scan_page = response.scan_page;
    flows[flow].span.scan_point = span.scan_point + length;
    flows[flow].span.ack_distance = response.ack_distance;
    live_pages += span_pages(flows[flow].span) - expected_pages;
    check_span(flow);
  endtask

  // Gives back the append that took the flow from span prior to its
  // present span. With lose set, the table line of the old scan page's entry
  // reads with an error, and the whole span must be freed instead.
  task automatic undo(int engine, int cell_number, hd_ret_span_t prior, bit lose);
    int flow = engine * CELLS + cell_number;
    hd_ret_span_t span = flows[flow].span;
    int length = span.scan_point - prior.scan_point;
    bit kept = prior.retainer != 0;
    int unsigned old_index = (prior.scan_point - 1) >> 12;
    int unsigned new_index = (span.scan_point - 1) >> 12;
    bit moved = kept && old_index != new_index;
    longint spoiled = -1;
    int kind;
    hd_ret_req_t request;
    hd_ret_rsp_t response;
    lose = lose && moved;
    kind = lose ? 3 : (!kept ? 0 : (moved ? 2 : 1));
    if (lose) begin
      spoiled = table_base_line + 16 * longint'(span.retainer) + (old_index % 256) / 16;
      poisoned[spoiled] = 1'b1;
    end
    request = '0;
    request.cell_index = CELL_W'(cell_number);
    request.op = RET_UNDO;
    request.span = span;
    request.seq = prior.scan_point;
    request.length = LEN_W'(length);
    send(engine, request, response);
    outcome_count[response.outcome]++;
    undo_count[kind]++;
    if (spoiled >= 0) poisoned.delete(spoiled);
    if (response.outcome != RET_DONE) begin
      fail($sformatf("flow %0d: give-back outcome %s", flow, response.outcome.name()));
    end
    if (lose || !kept) begin
      if (response.retainer != 0 || response.scan_page != 0 || response.ack_distance != 0) begin
        fail($sformatf(
             "flow %0d: give-back of kind %0d left retainer %0d page %0d distance %0d",
             flow,
             kind,
             response.retainer,
             response.scan_page,
             response.ack_distance
             ));
      end
    end else if (response.retainer != prior.retainer || response.scan_page != prior.scan_page ||
                 response.ack_distance != prior.ack_distance) begin
      fail($sformatf(
           "flow %0d: give-back answered retainer %0d page %0d distance %0d, expected %0d %0d %0d",
           flow,
           response.retainer,
           response.scan_page,
           response.ack_distance,
           prior.retainer,
           prior.scan_page,
           prior.ack_distance
           ));
    end
    if (lose) begin
      // Pages whose entries sit in the lost line stay allocated
      for (int unsigned index = ack_of(span) >> 12; index != new_index; index++) begin
        if ((index % 256) / 16 == (old_index % 256) / 16) leaked_pages++;
      end
      live_pages -= span_pages(span);
      live_retainers--;
      flows[flow].data.delete();
      flows[flow].span.retainer = 0;
      flows[flow].span.scan_page = 0;
      flows[flow].span.ack_distance = 0;
      flows[flow].span.scan_point = prior.scan_point;
      return;
    end
    for (int index = 0; index < length; index++) flows[flow].data.delete(prior.scan_point + index);
    live_pages -= span_pages(span) - span_pages(prior);
    if (!kept) live_retainers--;
    flows[flow].span = prior;
    check_span(flow);
  endtask

  int entry_errors = 0;

  // With entry_error set, the page-table line of one page that the
  // comparison must look up reads with an error
  task automatic compare(int engine, int cell_number, bit differ, bit error,
                         bit entry_error = 1'b0);
    int flow = engine * CELLS + cell_number;
    hd_ret_span_t span = flows[flow].span;
    int unsigned ack = ack_of(span);
    int unsigned first;
    int length;
    int offset = $urandom_range(90, 30);
    bytes_t frame;
    hd_ret_req_t request;
    hd_ret_rsp_t response;
    hd_ret_outcome_e expected;
    longint spoiled = -1;
    longint lost_line = -1;
    if (span.retainer == 0 || span.ack_distance == 0) return;
    first  = ack + $urandom_range(span.ack_distance - 1);
    length = $urandom_range(span.scan_point - first, 1);
    if (length > MAX_LENGTH) length = MAX_LENGTH;
    frame = random_bytes(offset);
    for (int index = 0; index < length; index++) frame.push_back(flows[flow].data[first+index]);
    expected = RET_EQUAL;
    if (differ) begin
      int at = $urandom_range(length - 1);
      frame[offset+at] = frame[offset+at] ^ 8'($urandom_range(255, 1));
      expected = RET_DIFFER;
    end
    if (error) begin
      int unsigned seq = first + $urandom_range(length - 1);
      bit valid;
      int page = span_page(span, seq >> 12, valid);
      spoiled = data_base_line + 64 * page + (seq % 4096) / 64;
      poisoned[spoiled] = 1'b1;
      expected = RET_ERROR;
    end
    if (entry_error) begin
      int unsigned scan_index = (span.scan_point - 1) >> 12;
      for (int unsigned index = first >> 12; index != ((first + length - 1) >> 12) + 1; index++) begin
        if (lost_line < 0 && (span.scan_page == 0 || index % 256 != scan_index % 256)) begin
          lost_line = table_base_line + 16 * longint'(span.retainer) + (index % 256) / 16;
        end
      end
      if (lost_line >= 0) begin
        poisoned[lost_line] = 1'b1;
        expected = RET_ERROR;
        entry_errors++;
      end
    end
    request = '0;
    request.cell_index = CELL_W'(cell_number);
    request.op = RET_COMPARE;
    request.span = span;
    request.seq = first;
    request.length = LEN_W'(length);
    request.handle = HANDLE_W'(store_frame(frame));
    request.offset = LEN_W'(offset);
    send(engine, request, response);
    outcome_count[response.outcome]++;
    if (spoiled >= 0) poisoned.delete(spoiled);
    if (lost_line >= 0) poisoned.delete(lost_line);
    if (response.outcome == RET_BUSY) return;
    if (response.outcome != expected) begin
      fail($sformatf(
           "flow %0d: compare of %0d bytes at %0h gave %s, expected %s",
           flow,
           length,
           first,
           response.outcome.name(),
           expected.name()
           ));
    end
    if (response.retainer != span.retainer || response.scan_page != span.scan_page ||
        response.ack_distance != span.ack_distance) begin
      fail($sformatf("flow %0d: compare changed the span fields", flow));
    end
  endtask

  task automatic acknowledge(int engine, int cell_number, bit to_scan);
    int flow = engine * CELLS + cell_number;
    hd_ret_span_t span = flows[flow].span;
    int unsigned ack = ack_of(span);
    int unsigned new_ack;
    int pages_before = span_pages(span);
    hd_ret_req_t request;
    hd_ret_rsp_t response;
    if (span.retainer == 0 || span.ack_distance == 0) return;
    new_ack = to_scan ? span.scan_point : ack + $urandom_range(span.ack_distance, 1);
    request = '0;
    request.cell_index = CELL_W'(cell_number);
    request.op = RET_ACK;
    request.span = span;
    request.seq = new_ack;
    send(engine, request, response);
    outcome_count[response.outcome]++;
    if (response.outcome != RET_DONE)
      fail($sformatf("flow %0d: ack outcome %s", flow, response.outcome.name()));
    if (response.ack_distance != span.scan_point - new_ack) begin
      fail($sformatf(
           "flow %0d: ack distance %0d, expected %0d",
           flow,
           response.ack_distance,
           span.scan_point - new_ack
           ));
    end
    if (new_ack == span.scan_point) begin
      if (response.retainer != 0 || response.scan_page != 0) begin
        fail($sformatf("flow %0d: empty span keeps retainer %0d", flow, response.retainer));
      end
      flows[flow].span.retainer  = 0;
      flows[flow].span.scan_page = 0;
      live_retainers--;
    end else if (response.retainer != span.retainer || response.scan_page != span.scan_page) begin
      fail($sformatf("flow %0d: ack changed the retainer or scan page", flow));
    end
    for (int unsigned seq = ack; seq != new_ack; seq++) flows[flow].data.delete(seq);
    flows[flow].span.ack_distance = response.ack_distance;
    live_pages -= pages_before - span_pages(flows[flow].span);
    check_span(flow);
  endtask

  task automatic release_span(int engine, int cell_number);
    int flow = engine * CELLS + cell_number;
    hd_ret_span_t span = flows[flow].span;
    hd_ret_req_t request;
    hd_ret_rsp_t response;
    if (span.retainer == 0) return;
    request = '0;
    request.cell_index = CELL_W'(cell_number);
    request.op = RET_RELEASE;
    request.span = span;
    send(engine, request, response);
    outcome_count[response.outcome]++;
    if (response.outcome != RET_DONE || response.retainer != 0 || response.scan_page != 0) begin
      fail(
          $sformatf(
          "flow %0d: release gave %s retainer %0d", flow, response.outcome.name(), response.retainer
          ));
    end
    live_pages -= span_pages(span);
    live_retainers--;
    flows[flow].data.delete();
    flows[flow].span.retainer = 0;
    flows[flow].span.scan_page = 0;
    flows[flow].span.ack_distance = 0;
  endtask

  // The context lets go of the span first, then the age port frees it
  task automatic age_out(int engine, int cell_number);
    int flow = engine * CELLS + cell_number;
    hd_ret_age_t rel;
    if (flows[flow].span.retainer == 0) return;
    rel.slot = SLOT_W'(flow * 7 + 3);
    rel.flow_id = 32'(flow) * 32'h9E37_79B9;
    rel.dir = 1'(flow);
    rel.span = flows[flow].span;
    live_pages -= span_pages(rel.span);
    live_retainers--;
    flows[flow].data.delete();
    flows[flow].span.retainer = 0;
    flows[flow].span.scan_page = 0;
    flows[flow].span.ack_distance = 0;
    aged_expect.push_back(rel);
    expected_events++;
    age_queue.push_back(rel);
  endtask

  hd_ret_age_t age_queue[$];

  initial age_port.valid = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      age_port.valid <= 1'b0;
    end else begin
      if (age_port.valid && age_port.ready) age_port.valid <= 1'b0;
      if ((!age_port.valid || age_port.ready) && age_queue.size() != 0) begin
        age_port.valid <= 1'b1;
        age_port.rel   <= age_queue.pop_front();
      end
    end
  end

  // Release events, each checked against the span it names
  initial events.ready = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      events.ready <= 1'b0;
    end else begin
      events.ready <= BURST || $urandom_range(99) < 70;
      if (events.valid && events.ready) begin
        hd_ret_age_t rel;
        logic [31:0] ack_field;
        logic [31:0] scan_field;
        logic [15:0] pages_field;
        ack_field   = events.event_rec.body[31:0];
        scan_field  = events.event_rec.body[63:32];
        pages_field = events.event_rec.body[79:64];
        released_events++;
        // Readers finish out of order, so the event is matched by its flow
        begin
          int found;
          found = -1;
          foreach (aged_expect[index]) begin
            if (found < 0 && events.event_rec.hdr.flow_id == aged_expect[index].flow_id &&
                events.event_rec.hdr.flags[0] == aged_expect[index].dir &&
                scan_field == aged_expect[index].span.scan_point) begin
              found = index;
            end
          end
          if (found < 0) begin
            fail($sformatf("release event %p with no aged span", events.event_rec.hdr));
          end else begin
            rel = aged_expect[found];
            aged_expect.delete(found);
            if (events.event_rec.hdr.kind != EVENT_RELEASE ||
                events.event_rec.hdr.slot != 32'(rel.slot) || ack_field != ack_of(
                    rel.span
                ) || int'(pages_field) != span_pages(
                    rel.span
                )) begin
              fail($sformatf("release event %p for span %p", events.event_rec.hdr, rel.span));
            end
          end
        end
      end
    end
  end

  // Random traffic for one engine
  task automatic drive(int engine);
    for (int request = 0; request < REQUESTS; request++) begin
      int cell_number = $urandom_range(CELLS - 1);
      int pick = $urandom_range(99);
      hd_ret_outcome_e outcome;
      if (pick < ACK_PCT) begin
        acknowledge(engine, cell_number, $urandom_range(3) == 0);
      end else if (pick < ACK_PCT + COMPARE_PCT) begin
        compare(engine, cell_number, $urandom_range(99) < DIFFER_PCT,
                $urandom_range(99) < ERROR_PCT, $urandom_range(99) < ENTRY_PCT);
      end else if (pick < ACK_PCT + COMPARE_PCT + RELEASE_PCT) begin
        release_span(engine, cell_number);
      end else if (pick < ACK_PCT + COMPARE_PCT + RELEASE_PCT + AGE_PCT) begin
        age_out(engine, cell_number);
      end else begin
        int flow = engine * CELLS + cell_number;
        hd_ret_span_t prior = flows[flow].span;
        append(engine, cell_number, $urandom_range(MAX_LENGTH, 1), outcome);
        if (outcome == RET_DONE && $urandom_range(99) < UNDO_PCT) begin
          undo(engine, cell_number, prior, $urandom_range(99) < LOSE_PCT);
          requests_done++;
        end
      end
      requests_done++;
    end
    drivers_done++;
  endtask

  // ---------------------------------------------------------------------------
  // Scenario
  // ---------------------------------------------------------------------------

  task automatic reset_all();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    foreach (flows[flow]) begin
      flows[flow].span = '0;
      flows[flow].span.scan_point = $urandom();
      flows[flow].data.delete();
    end
    live_pages = 0;
    live_retainers = 0;
    leaked_pages = 0;
    undo_count = '{default: 0};
    seg_sent = 0;
    seg_back = 0;
    outcome_count = '{default: 0};
    released_events = 0;
    expected_events = 0;
    stat_window = 0;
    stat_full = 0;
    stat_busy = 0;
    stat_conflict = 0;
    stat_release = 0;
    aged_expect.delete();
    age_queue.delete();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // The routed netlist keeps no allocator levels, so a netlist run checks the
  // pages through the page tables and responses alone
  task automatic check_levels();
`ifdef HD_ROUTED_RET
    repeat (40) @(posedge clk);
`else
    int pool = int'(u_dut.pool_count);
    repeat (40) @(posedge clk);
    pool = int'(u_dut.pool_count);
    if (int'(u_dut.u_pool.pages_free) + pool + live_pages + leaked_pages != LIMIT - 1) begin
      fail($sformatf(
           "pages: %0d free, %0d pooled, %0d live, %0d leaked, limit %0d",
           u_dut.u_pool.pages_free,
           pool,
           live_pages,
           leaked_pages,
           LIMIT
           ));
    end
    if (int'(u_dut.u_pool.retainers_free) + int'(u_dut.u_pool.retainer_count) + live_retainers != LIMIT - 1) begin
      fail($sformatf(
           "retainers: %0d free, %0d pooled, %0d live",
           u_dut.u_pool.retainers_free,
           u_dut.u_pool.retainer_count,
           live_retainers
           ));
    end
`endif
  endtask

  // The span fills RETAIN_WINDOW to its last page with the acknowledgement
  // point inside a page, then a retransmission at that point is compared
  task automatic window_case();
    hd_ret_outcome_e outcome;
    int flow = 0;
    append(0, 0, 1000, outcome);
    acknowledge_to(0, 0, ack_of(flows[flow].span) + 300);
    while (1) begin
      int unsigned ack = ack_of(flows[flow].span);
      int room = ((ack >> 12) + WINDOW) * 4096 - flows[flow].span.scan_point;
      if (room == 0) break;
      append(0, 0, room > 2000 ? 2000 : room, outcome);
      if (outcome != RET_DONE) begin
        fail("window filling append refused");
        return;
      end
    end
    if (span_pages(flows[flow].span) != WINDOW) fail("span is not at the window");
    append(0, 0, 1, outcome);
    if (outcome != RET_WINDOW) fail("append past the window accepted");
    compare_at(0, 0, ack_of(flows[flow].span), 200, 1'b0);
    compare_at(0, 0, ack_of(flows[flow].span), 200, 1'b1);
    compare_at(0, 0, flows[flow].span.scan_point - 100, 100, 1'b0);
    acknowledge_to(0, 0, ack_of(flows[flow].span) + 4000);
    append(0, 0, 3000, outcome);
    if (outcome != RET_DONE) fail("append after the window moved refused");
  endtask

  task automatic acknowledge_to(int engine, int cell_number, int unsigned new_ack);
    int flow = engine * CELLS + cell_number;
    hd_ret_span_t span = flows[flow].span;
    int unsigned ack = ack_of(span);
    int pages_before = span_pages(span);
    hd_ret_req_t request;
    hd_ret_rsp_t response;
    request = '0;
    request.cell_index = CELL_W'(cell_number);
    request.op = RET_ACK;
    request.span = span;
    request.seq = new_ack;
    send(engine, request, response);
    if (response.outcome != RET_DONE || response.ack_distance != span.scan_point - new_ack) begin
      fail($sformatf(
           "ack to %0h: %s distance %0d", new_ack, response.outcome.name(), response.ack_distance));
    end
    for (int unsigned seq = ack; seq != new_ack; seq++) flows[flow].data.delete(seq);
    flows[flow].span.ack_distance = response.ack_distance;
    if (new_ack == span.scan_point) begin
      flows[flow].span.retainer  = 0;
      flows[flow].span.scan_page = 0;
      live_retainers--;
    end
    live_pages -= pages_before - span_pages(flows[flow].span);
    check_span(flow);
  endtask

  task automatic compare_at(int engine, int cell_number, int unsigned first, int length,
                            bit differ);
    int flow = engine * CELLS + cell_number;
    int offset = 54;
    bytes_t frame = random_bytes(offset);
    hd_ret_req_t request;
    hd_ret_rsp_t response;
    for (int index = 0; index < length; index++) frame.push_back(flows[flow].data[first+index]);
    if (differ) frame[offset+length-1] ^= 8'h20;
    request = '0;
    request.cell_index = CELL_W'(cell_number);
    request.op = RET_COMPARE;
    request.span = flows[flow].span;
    request.seq = first;
    request.length = LEN_W'(length);
    request.handle = HANDLE_W'(store_frame(frame));
    request.offset = LEN_W'(offset);
    send(engine, request, response);
    outcome_count[response.outcome]++;
    if (response.outcome != (differ ? RET_DIFFER : RET_EQUAL)) begin
      fail($sformatf("compare at %0h of %0d bytes gave %s", first, length, response.outcome.name()
           ));
    end
  endtask

  // The store is filled to its last page, a few pages are freed by
  // acknowledgements and the store is left idle. Appends that follow must
  // take exactly the free pages before the first FULL.
  task automatic exhaust_case();
    hd_ret_outcome_e outcome;
    int unsigned     ack;
    int              flow = 0;
    int              free_pages;
    int              taken = 0;

    foreach (flows[index]) flows[index].span.scan_point &= ~32'hFFF;

    while (live_pages < LIMIT - 2) begin
      append(flow / CELLS, flow % CELLS, 4096, outcome);
      if (outcome != RET_DONE) begin
        fail($sformatf("fill refused with %0d of %0d pages live", live_pages, LIMIT - 1));
        return;
      end
      flow = (flow + 1) % FLOWS;
    end

    for (int index = 0; index < FREED; index++) begin
      ack = ack_of(flows[index].span);
      acknowledge_to(index / CELLS, index % CELLS, ack + 4096);
    end
    repeat (2000) @(posedge clk);

    free_pages = LIMIT - 1 - live_pages;
    for (int index = 0; index <= free_pages; index++) begin
      append(flow / CELLS, flow % CELLS, 4096, outcome);
      if (outcome == RET_DONE) taken++;
      else if (outcome != RET_FULL) fail($sformatf("append outcome %s", outcome.name()));
      if (outcome == RET_FULL && index < free_pages) begin
        fail($sformatf("FULL with %0d of %0d free pages taken", taken, free_pages));
      end
      flow = (flow + 1) % FLOWS;
      repeat (1500) @(posedge clk);
    end
    $display("EXHAUST %0d of %0d free pages taken", taken, free_pages);
    if (taken != free_pages) fail("free pages left untaken");
  endtask

  // Appends of a minimum-size frame's payload from every engine at once. At
  // 148.8 Mpps and 425 MHz one arrives every 2.86 cycles.
  task automatic rate_case();
    longint start;
    longint cycles;
    real    rate;
    seg_stop = 1'b1;
    start = now;
    for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
      automatic int driver = engine;
      fork
        for (int round = 0; round < REQUESTS; round++) begin
          hd_ret_outcome_e outcome;
          append(driver, round % CELLS, $urandom_range(10, 1), outcome);
          requests_done++;
        end
      join_none
    end
    wait fork;
    cycles = now - start;
    rate   = real'(requests_done) / real'(cycles);
    $display("RATE %0d appends in %0d cycles, %0.3f per cycle, target 0.350", requests_done,
             cycles, rate);
    if (rate < 0.350) fail("appends below the minimum-frame packet rate");
  endtask

  // Both directions of a flow at the minimum frame size. Cells 2k and 2k + 1
  // are the two directions. Every append after the first of a pair opens its
  // span again and is followed by an acknowledgement that empties the other
  // span, so each frame takes a page and a retainer and frees one of each.
  task automatic churn_case();
    longint start;
    longint cycles;
    real    rate;
    int     appends = 0;
    seg_stop = 1'b1;
    start = now;
    for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
      automatic int driver = engine;
      fork
        for (int round = 0; round < REQUESTS; round++) begin
          for (int pair = 0; pair < CELLS / 2; pair++) begin
            hd_ret_outcome_e outcome;
            int sender = 2 * pair + round % 2;
            append(driver, sender, 6, outcome);
            acknowledge(driver, sender ^ 1, 1'b1);
            appends++;
          end
        end
      join_none
    end
    wait fork;
    cycles = now - start;
    rate   = real'(appends) / real'(cycles);
    $display("CHURN %0d appends in %0d cycles, %0.3f per cycle, %0d FULL", appends, cycles, rate,
             outcome_count[RET_FULL]);
    if (outcome_count[RET_FULL] != 0) fail("appends answered FULL with free pages and retainers");
    if (rate < 0.350) fail("appends below the minimum-frame packet rate");
  endtask

  // Every flow opens a span, then the flows whose retainer is a multiple of
  // 64 empty theirs, which leaves about one free bit a bitmap word. All
  // engines then open those spans again at once with appends of up to five
  // pages, so the page pool runs short while the bitmaps still hold free
  // indices, and the appends must wait, not fail.
  int pool_waits = 0;

`ifndef HD_ROUTED_RET
  always @(posedge clk) begin
    if (rst_n && u_dut.decide_valid && u_dut.decide_wait) pool_waits++;
  end
`endif

  task automatic refill_case();
    int reopen[ENGINE_COUNT][$];
    int total = 0;
    seg_stop = 1'b1;
    for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
      automatic int driver = engine;
      fork
        for (int cell_number = 0; cell_number < CELLS; cell_number++) begin
          hd_ret_outcome_e outcome;
          append(driver, cell_number, 1, outcome);
          if (outcome != RET_DONE) fail($sformatf("opening append gave %s", outcome.name()));
        end
      join_none
    end
    wait fork;

    foreach (flows[flow]) begin
      if (flows[flow].span.retainer % 64 == 0) begin
        acknowledge(flow / CELLS, flow % CELLS, 1'b1);
        reopen[flow/CELLS].push_back(flow % CELLS);
        total++;
      end
    end
    repeat (2000) @(posedge clk);

    for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
      automatic int driver = engine;
      fork
        foreach (reopen[driver][index]) begin
          hd_ret_outcome_e outcome;
          append(driver, reopen[driver][index], 16000, outcome);
          if (outcome != RET_DONE) fail($sformatf("reopening append gave %s", outcome.name()));
        end
      join_none
    end
    wait fork;
    $display("REFILL %0d spans reopened, %0d cycles of appends waiting for a pool, %0d FULL",
             total, pool_waits, outcome_count[RET_FULL]);
    if (pool_waits == 0) fail("no append waited for a pool, so the case was not reached");
  endtask

  // Sixteen comparisons fill the read side; the others are refused
  task automatic busy_case();
    hd_ret_outcome_e outcome;
    int accepted = 0;
    int busy = 0;
    for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
      for (int cell_number = 0; cell_number < CELLS; cell_number++)
      append(engine, cell_number, 2000, outcome);
    end
    for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
      automatic int driver = engine;
      fork
        for (int round = 0; round < 2 * CELLS; round++) begin
          compare(driver, round % CELLS, 1'b0, 1'b0);
        end
      join_none
    end
    wait fork;
    busy = outcome_count[RET_BUSY];
    accepted = outcome_count[RET_EQUAL];
    $display("BUSY %0d of %0d comparisons refused", busy, busy + accepted);
    if (busy == 0) fail("no comparison was refused with the read side full");
    if (accepted < RET_COMPARES) fail($sformatf("only %0d comparisons taken", accepted));
  endtask

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $display("ERROR watchdog: %0d requests done", requests_done);
    $display("RESULT: FAIL %s watchdog", TEST);
    $finish;
  end

  initial begin
    for (int engine = 0; engine < ENGINE_COUNT; engine++) req_port_valid[engine] = 1'b0;
    data_base_line  = longint'(retain_base) / 64;
    table_base_line = data_base_line + 64 * longint'(LIMIT);
    reset_all();
    wait (dut_ready);

    if (TEST == "ret_window") begin
      seg_stop = 1'b1;
      window_case();
      check_levels();
    end else if (TEST == "ret_exhaust") begin
      seg_stop = 1'b1;
      exhaust_case();
      check_levels();
    end else if (TEST inside {"ret_rate", "ret_rate_open"}) begin
      rate_case();
    end else if (TEST inside {"ret_churn", "ret_refill"}) begin
      if (TEST == "ret_churn") churn_case();
      else refill_case();
      repeat (400) @(posedge clk);
      check_unique();
      check_levels();
    end else if (TEST == "ret_busy") begin
      seg_stop = 1'b1;
      busy_case();
    end else begin
      for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
        automatic int driver = engine;
        fork
          drive(driver);
        join_none
      end
      if (RESET_MID) begin
        wait (requests_done >= REQUESTS);
        @(negedge clk);
        disable fork;
        for (int engine = 0; engine < ENGINE_COUNT; engine++) req_port_valid[engine] = 1'b0;
        $display("RESET after %0d requests", requests_done);
        reset_all();
        // A request in the first cycle after reset waits for the sweep
        drivers_done = 0;
        for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
          automatic int driver = engine;
          fork
            drive(driver);
          join_none
        end
      end
      if (CLEAR_MID) begin
        // A table clear comes with no request in progress and frees everything
        wait (drivers_done == ENGINE_COUNT);
        wait (age_queue.size() == 0);
        repeat (400) @(posedge clk);
        check_levels();
        @(negedge clk);
        clear = 1'b1;
        @(negedge clk);
        clear = 1'b0;
        foreach (flows[flow]) begin
          flows[flow].span = '0;
          flows[flow].span.scan_point = $urandom();
          flows[flow].data.delete();
        end
        live_pages = 0;
        live_retainers = 0;
        leaked_pages = 0;
        wait (dut_ready);
        check_levels();
        $display("CLEAR after %0d requests", requests_done);
        drivers_done = 0;
        for (int engine = 0; engine < ENGINE_COUNT; engine++) begin
          automatic int driver = engine;
          fork
            drive(driver);
          join_none
        end
      end
      wait (drivers_done == ENGINE_COUNT);
      wait (age_queue.size() == 0);
      seg_stop = 1'b1;
      repeat (200) @(posedge clk);
      foreach (flows[flow]) check_span(flow, 1'b1);
      check_unique();
      check_levels();
      if (released_events != expected_events) begin
        fail($sformatf("%0d release events, expected %0d", released_events, expected_events));
      end
      if (COMPARE_PCT == 0 && ACK_PCT == 0 && RELEASE_PCT == 0 && AGE_PCT == 0 && reads != 0) begin
        fail($sformatf("%0d HBM reads made by appends alone", reads));
      end
    end

    $display("OUTCOMES done %0d equal %0d differ %0d window %0d full %0d busy %0d error %0d",
             outcome_count[RET_DONE], outcome_count[RET_EQUAL], outcome_count[RET_DIFFER],
             outcome_count[RET_WINDOW], outcome_count[RET_FULL], outcome_count[RET_BUSY],
             outcome_count[RET_ERROR]);
    $display("MEMORY %0d reads, %0d writes, %0d live pages, segment reads %0d sent %0d back",
             reads, writes, live_pages, seg_sent, seg_back);
    if (seg_sent != seg_back) fail("segment reads lost on the shared port");
    if (TEST == "ret_full" && outcome_count[RET_FULL] == 0) fail("no append was refused FULL");
    if (TEST == "ret_errors" && outcome_count[RET_ERROR] == 0) fail("no comparison saw an error");
    if (ENTRY_PCT != 0) begin
      $display("ENTRY %0d comparisons with a lost page-table line", entry_errors);
      if (entry_errors < 20) fail("too few comparisons lost a page-table line");
    end
    if (TEST == "ret_release" && released_events == 0) fail("no release event");
    if (UNDO_PCT != 0) begin
      $display("UNDO opened %0d, same page %0d, new pages %0d, entry lost %0d, %0d pages leaked",
               undo_count[0], undo_count[1], undo_count[2], undo_count[3], leaked_pages);
      if (undo_count[0] == 0 || undo_count[1] == 0 || undo_count[2] == 0 ||
          (LOSE_PCT != 0 && undo_count[3] == 0)) begin
        fail("a kind of give-back was not reached");
      end
    end
    if (stat_window != outcome_count[RET_WINDOW] || stat_full != outcome_count[RET_FULL] ||
        stat_busy != outcome_count[RET_BUSY] || stat_conflict != outcome_count[RET_DIFFER] ||
        stat_release != released_events) begin
      fail($sformatf(
           "counter pulses %0d %0d %0d %0d %0d",
           stat_window,
           stat_full,
           stat_busy,
           stat_conflict,
           stat_release
           ));
    end
    if (errors == 0) $display("RESULT: PASS %s", TEST);
    else $display("RESULT: FAIL %s %0d errors", TEST, errors);
    $finish;
  end

endmodule
