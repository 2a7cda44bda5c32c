// =============================================================================
// hd_ret_read.sv: comparisons, frees, give-backs and releases
// =============================================================================

// Jobs run one at a time. A comparison reads the page-table entries of its
// pages, then streams its data lines through a ring of 32 read tags against
// the frame's realigned bytes. A free walks the span's pages one per cycle
// and reads a page-table line only when the walk enters it. A give-back
// walks from the old scan page, whose entry it keeps, to the new one.
module hd_ret_read
  import hd_pkg::*;
  import hd_ret_pkg::*;
#(
    parameter int RING    = 8,
    parameter int INDEX_W = 2,
    parameter int INDEX   = 0
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic          [HBM_LINE_ADDR_W-1:0] data_base_line,
    input  logic          [HBM_LINE_ADDR_W-1:0] table_base_line,
    input  logic          [         TIME_W-1:0] time_ns,
    // Jobs
    input  logic                                job_valid,
    output logic                                job_ready,
    input  ret_read_job_t                       job,
    // Memory reads
    output logic                                mem_valid,
    input  logic                                mem_ready,
    output hd_mem_req_t                         mem_req,
    input  logic                                mem_rsp_valid,
    // Reads are of one line, so index and last carry nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  hd_mem_rsp_t                         mem_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    // Frame bytes
    output logic                                align_valid,
    input  logic                                align_ready,
    output logic          [       HANDLE_W-1:0] align_handle,
    output logic          [          LEN_W-1:0] align_offset,
    output logic          [          SEQ_W-1:0] align_seq,
    output logic          [          LEN_W-1:0] align_length,
    input  logic                                line_valid,
    output logic                                line_ready,
    input  logic          [         DATA_W-1:0] line_data,
    input  logic          [     LINE_BYTES-1:0] line_mask,
    // Line numbers come from the ring, in the same order
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [  LINE_NUMBER_W-1:0] line_number,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                line_last,
    // Frees
    output logic                                free_valid,
    input  logic                                free_ready,
    output logic                                free_retainer,
    output logic          [     RET_PAGE_W-1:0] free_index,
    // Results
    output logic                                rsp_valid,
    input  logic                                rsp_ready,
    output ret_response_t                       rsp,
    output logic                                event_valid,
    input  logic                                event_ready,
    output hd_event_t                           event_rec
);

  typedef enum logic [3:0] {
    READ_IDLE       = 4'd0,
    READ_ENTRIES    = 4'd1,
    READ_ENTRY_WAIT = 4'd2,
    READ_START      = 4'd3,
    READ_DATA       = 4'd4,
    READ_WALK       = 4'd5,
    READ_LINE_WAIT  = 4'd6,
    READ_RETAINER   = 4'd7,
    READ_RESPOND    = 4'd8,
    READ_EVENT      = 4'd9
  } read_state_e;

  localparam int ENTRY_SHIFT = $clog2(ENTRIES_PER_LINE);
  localparam int RING_W = $clog2(RING);
  localparam int COUNT_W = 16;

  read_state_e                      state;
  logic          [      TIME_W-1:0] job_time;
  ret_read_job_t                    current;
  logic          [       SEQ_W-1:0] ack_point;
  logic          [       SEQ_W-1:0] end_seq;
  logic          [PAGE_INDEX_W-1:0] scan_index;
  logic                             is_compare;
  logic                             is_ack;
  logic                             is_undo;
  logic          [  RET_DIST_W-1:0] undo_distance;
  logic                             undo_kept;
  logic                             undo_keep;
  logic                             undo_failed;
  logic          [  RET_PAGE_W-1:0] undo_page;

  assign ack_point  = current.req.span.scan_point - SEQ_W'(current.req.span.ack_distance);
  assign end_seq    = current.req.seq + SEQ_W'(current.req.length) - 1'b1;
  assign scan_index = page_of(current.req.span.scan_point - 1'b1);
  assign is_compare = !current.aged && current.req.op == RET_COMPARE;
  assign is_ack     = !current.aged && current.req.op == RET_ACK;
  assign is_undo    = !current.aged && current.req.op == RET_UNDO;
  assign job_ready  = rst_n && (state == READ_IDLE);

  // The span before a give-back's append ends at its seq; a distance of 0
  // there means the append opened the span
  assign undo_distance = current.req.span.ack_distance - RET_DIST_W'(current.req.length);
  assign undo_kept = undo_distance != '0;

  // ---------------------------------------------------------------------------
  // Comparison entries
  // ---------------------------------------------------------------------------

  logic [PAGE_INDEX_W-1:0]                 compare_first;
  logic [   PAGE_SLOT_W:0]                 compare_pages;
  logic [   PAGE_SLOT_W:0]                 entry_issued;
  logic [   PAGE_SLOT_W:0]                 entry_answered;
  logic [PAGE_INDEX_W-1:0]                 entry_page_index;
  logic                                    entry_known;
  logic                                    entry_issue;
  logic [  PAGE_SLOTS-1:0][RET_PAGE_W-1:0] pages;
  logic                                    compare_error;
  logic                                    compare_differ;
  logic                                    entries_done;

  assign compare_first    = page_of(current.req.seq);
  assign entry_page_index = compare_first + PAGE_INDEX_W'(entry_issued);
  assign entry_known      = current.req.span.scan_page != '0 && entry_page_index == scan_index;
  assign entry_issue      = (state == READ_ENTRIES) && !entries_done && !entry_known && mem_ready;

  // ---------------------------------------------------------------------------
  // Comparison data ring
  // ---------------------------------------------------------------------------

  logic [LINE_NUMBER_W-1:0] data_first;
  logic [LINE_NUMBER_W-1:0] data_lines;
  logic [LINE_NUMBER_W-1:0] data_issued;
  logic [LINE_NUMBER_W-1:0] data_fetched;
  logic [       RING_W-1:0] fetch_slot;
  logic [       RING_W-1:0] issue_slot;
  logic [         RING-1:0] ring_valid;
  logic [         RING-1:0] ring_error;
  logic                     data_issue;
  logic [LINE_NUMBER_W-1:0] data_line;
  logic [ PAGE_INDEX_W-1:0] data_page_index;
  logic [  PAGE_SLOT_W-1:0] data_page_offset;
  logic [         RING_W:0] data_inflight;
  logic                     fetch;
  logic                     fetched_valid;
  logic                     fetched_error;
  logic [       DATA_W-1:0] fetched_data;
  logic                     consume;
  logic [       DATA_W-1:0] byte_mask;

  assign data_line = data_first + data_issued;
  assign data_page_index = data_line[LINE_NUMBER_W-1:PAGE_LINE_SHIFT];
  assign data_page_offset = PAGE_SLOT_W'(data_page_index - compare_first);
  assign data_inflight = (RING_W + 1)'(data_issued - data_fetched);
  assign issue_slot = data_issued[RING_W-1:0];
  assign fetch_slot = data_fetched[RING_W-1:0];
  assign data_issue = (state == READ_DATA) && (data_issued != data_lines) &&
      (data_inflight < (RING_W + 1)'(RING)) && mem_ready;

  assign consume = fetched_valid && line_valid && (state == READ_DATA);
  assign line_ready = consume;
  assign fetch = (state == READ_DATA) && ring_valid[fetch_slot] && (!fetched_valid || consume);

  always_comb begin
    for (int lane = 0; lane < LINE_BYTES; lane++) begin
      byte_mask[8*lane+:8] = {8{line_mask[lane]}};
    end
  end

  hd_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(RING)
  ) u_ring (
      .clk          (clk),
      .write_enable (mem_rsp_valid && state == READ_DATA),
      .write_address(mem_rsp.tag[RING_W-1:0]),
      .write_data   (mem_rsp.data),
      .read_enable  (fetch),
      .read_address (fetch_slot),
      .read_data    (fetched_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || state != READ_DATA) begin
      ring_valid    <= '0;
      fetched_valid <= 1'b0;
    end else begin
      if (mem_rsp_valid) begin
        ring_valid[mem_rsp.tag[RING_W-1:0]] <= 1'b1;
      end
      if (fetch) begin
        ring_valid[fetch_slot] <= 1'b0;
      end
      if (fetch) begin
        fetched_valid <= 1'b1;
      end else if (consume) begin
        fetched_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mem_rsp_valid) begin
      ring_error[mem_rsp.tag[RING_W-1:0]] <= mem_rsp.error;
    end
    if (fetch) begin
      fetched_error <= ring_error[fetch_slot];
    end
  end

  // ---------------------------------------------------------------------------
  // Free walk
  // ---------------------------------------------------------------------------

  logic [           PAGE_INDEX_W-1:0] walk_index;
  logic [           PAGE_INDEX_W-1:0] walk_end;
  logic                               walk_scan_page;
  logic                               buffer_valid;
  logic [RET_ENTRY_W-ENTRY_SHIFT-1:0] buffer_line;
  logic [                 LINE_W-1:0] buffer_data;
  logic                               buffer_error;
  logic                               buffer_hit;
  logic [                ENTRY_W-1:0] walk_word;
  logic                               walk_step;
  logic                               walk_read;
  logic [                COUNT_W-1:0] freed_pages;
  logic                               span_empty;
  logic                               span_held;
  logic                               keep_step;
  logic                               keep_lost;

  assign walk_scan_page = current.req.span.scan_page != '0 && walk_index == scan_index;
  assign buffer_hit = buffer_valid && (buffer_line == walk_index[RET_ENTRY_W-1:ENTRY_SHIFT]);
  assign walk_word = buffer_data[ENTRY_W*walk_index[ENTRY_SHIFT-1:0]+:ENTRY_W];
  assign walk_read = (state == READ_WALK) && (walk_index != walk_end) && !walk_scan_page &&
      !buffer_hit && mem_ready;

  // The first step of a give-back into a kept span takes the old scan page
  // from its entry instead of freeing it. When that entry is lost the walk
  // starts again at the acknowledgement point and frees the whole span.
  assign keep_step = state == READ_WALK && undo_keep && (walk_scan_page || buffer_hit);
  assign keep_lost = keep_step && !walk_scan_page && (buffer_error || !walk_word[ENTRY_VALID]);

  // A page is freed when its entry is valid; an entry lost to a read error
  // leaks its page until the next table clear
  always_comb begin
    free_valid    = 1'b0;
    free_retainer = 1'b0;
    free_index    = '0;
    walk_step     = 1'b0;
    if (keep_step) begin
      walk_step = !keep_lost;
    end else if (state == READ_WALK && walk_index != walk_end) begin
      if (walk_scan_page) begin
        free_valid = 1'b1;
        free_index = current.req.span.scan_page;
        walk_step  = free_ready;
      end else if (buffer_hit) begin
        free_valid = !buffer_error && walk_word[ENTRY_VALID];
        free_index = walk_word[RET_PAGE_W-1:0];
        walk_step  = free_ready || !free_valid;
      end
    end else if (state == READ_RETAINER) begin
      free_valid    = 1'b1;
      free_retainer = 1'b1;
      free_index    = current.req.span.retainer;
    end
  end

  // ---------------------------------------------------------------------------
  // Memory requests
  // ---------------------------------------------------------------------------

  logic [RET_ENTRY_W-ENTRY_SHIFT-1:0] read_line;

  assign read_line = (state == READ_ENTRIES) ? entry_page_index[RET_ENTRY_W-1:ENTRY_SHIFT] :
      walk_index[RET_ENTRY_W-1:ENTRY_SHIFT];

  always_comb begin
    mem_req = '0;
    mem_req.group_last = 1'b1;
    if (state == READ_DATA) begin
      mem_req.line = data_base_line + HBM_LINE_ADDR_W'({pages[data_page_offset],
                                                         PAGE_LINE_SHIFT'(0)}) +
          HBM_LINE_ADDR_W'(data_line[PAGE_LINE_SHIFT-1:0]);
      mem_req.tag = TAG_W'({INDEX_W'(INDEX), issue_slot});
    end else begin
      mem_req.line = table_base_line + HBM_LINE_ADDR_W'({current.req.span.retainer,
                                                         TABLE_LINE_SHIFT'(0)}) +
          HBM_LINE_ADDR_W'(read_line);
      mem_req.tag = TAG_W'({INDEX_W'(INDEX), RING_W'(entry_issued)});
    end
  end

  assign mem_valid = rst_n && (((state == READ_ENTRIES) && !entries_done && !entry_known) ||
      ((state == READ_DATA) && (data_issued != data_lines) &&
      (data_inflight < (RING_W + 1)'(RING))) || ((state == READ_WALK) &&
      (walk_index != walk_end) && !walk_scan_page && !buffer_hit));

  assign align_valid = state == READ_START && !compare_error;
  assign align_handle = current.req.handle;
  assign align_offset = current.req.offset;
  assign align_seq = current.req.seq;
  assign align_length = current.req.length;

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------

  assign entries_done = entry_issued == compare_pages;
  assign span_held = current.req.span.retainer != '0 && current.req.span.ack_distance != '0;
  assign span_empty = is_undo ? (!undo_kept || undo_failed) :
      (!is_ack || (current.req.seq == current.req.span.scan_point));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= READ_IDLE;
    end else begin
      case (state)
        READ_IDLE: begin
          if (job_valid) begin
            state <= (!job.aged && job.req.op == RET_COMPARE) ? READ_ENTRIES : READ_WALK;
          end
        end
        READ_ENTRIES: begin
          if (entries_done) begin
            state <= READ_ENTRY_WAIT;
          end
        end
        READ_ENTRY_WAIT: begin
          if (entry_answered == compare_pages || (mem_rsp_valid &&
              entry_answered + 1'b1 == compare_pages)) begin
            state <= READ_START;
          end
        end
        READ_START: begin
          if (compare_error) begin
            state <= READ_RESPOND;
          end else if (align_ready) begin
            state <= READ_DATA;
          end
        end
        READ_DATA: begin
          if (consume && line_last) begin
            state <= READ_RESPOND;
          end
        end
        READ_WALK: begin
          if (!span_held || walk_index == walk_end) begin
            state <= (current.req.span.retainer != '0 && span_empty) ? READ_RETAINER :
                (current.aged ? READ_EVENT : READ_RESPOND);
          end else if (walk_read) begin
            state <= READ_LINE_WAIT;
          end
        end
        READ_LINE_WAIT: begin
          if (mem_rsp_valid) begin
            state <= READ_WALK;
          end
        end
        READ_RETAINER: begin
          if (free_ready) begin
            state <= current.aged ? READ_EVENT : READ_RESPOND;
          end
        end
        READ_RESPOND: begin
          if (rsp_ready) begin
            state <= READ_IDLE;
          end
        end
        default: begin
          if (event_ready) begin
            state <= READ_IDLE;
          end
        end
      endcase
    end
  end

  // Entry reads answer in any order; each carries its page slot as tag
  always_ff @(posedge clk) begin
    if (state == READ_IDLE && job_valid) begin
      current        <= job;
      job_time       <= time_ns;
      entry_issued   <= '0;
      entry_answered <= '0;
      compare_error  <= 1'b0;
      compare_differ <= 1'b0;
      data_issued    <= '0;
      data_fetched   <= '0;
      buffer_valid   <= 1'b0;
      freed_pages    <= '0;
      undo_failed    <= 1'b0;
      undo_keep      <= 1'b0;
      walk_index     <= page_of(job.req.span.scan_point - SEQ_W'(job.req.span.ack_distance));
      if (!job.aged && job.req.op == RET_UNDO) begin
        if (job.req.span.ack_distance != RET_DIST_W'(job.req.length)) begin
          undo_keep  <= 1'b1;
          walk_index <= page_of(job.req.seq - 1'b1);
        end else begin
          walk_index <= page_of(job.req.seq);
        end
      end
    end else begin
      if (state == READ_ENTRIES && !entries_done && (entry_known || entry_issue)) begin
        if (entry_known) begin
          pages[entry_issued[PAGE_SLOT_W-1:0]] <= current.req.span.scan_page;
          entry_answered <= entry_answered + 1'b1;
        end
        entry_issued <= entry_issued + 1'b1;
      end
      if ((state == READ_ENTRIES || state == READ_ENTRY_WAIT) && mem_rsp_valid) begin
        logic [LINE_W-1:0] line;
        logic [ENTRY_SHIFT-1:0] entry;
        logic [ENTRY_W-1:0] word;
        entry = ENTRY_SHIFT'(compare_first + PAGE_INDEX_W'(mem_rsp.tag[PAGE_SLOT_W-1:0]));
        line  = mem_rsp.data;
        word  = line[ENTRY_W*entry+:ENTRY_W];
        pages[mem_rsp.tag[PAGE_SLOT_W-1:0]] <= word[RET_PAGE_W-1:0];
        if (mem_rsp.error || !word[ENTRY_VALID]) begin
          compare_error <= 1'b1;
        end
        entry_answered <= entry_answered + 1'b1 + (PAGE_SLOT_W + 1)'(state == READ_ENTRIES &&
            !entries_done && entry_known);
      end
      if (data_issue) begin
        data_issued <= data_issued + 1'b1;
      end
      if (fetch) begin
        data_fetched <= data_fetched + 1'b1;
      end
      if (consume) begin
        if (fetched_error) begin
          compare_error <= 1'b1;
        end
        if (((fetched_data ^ line_data) & byte_mask) != '0) begin
          compare_differ <= 1'b1;
        end
      end
      if (walk_step) begin
        walk_index <= walk_index + 1'b1;
        if (free_valid) begin
          freed_pages <= freed_pages + 1'b1;
        end
      end
      if (keep_step) begin
        undo_keep <= 1'b0;
        undo_page <= walk_scan_page ? current.req.span.scan_page : walk_word[RET_PAGE_W-1:0];
      end
      if (keep_lost) begin
        undo_failed <= 1'b1;
        walk_index  <= page_of(ack_point);
      end
      if (state == READ_LINE_WAIT && mem_rsp_valid) begin
        buffer_valid <= 1'b1;
        buffer_line  <= walk_index[RET_ENTRY_W-1:ENTRY_SHIFT];
        buffer_data  <= mem_rsp.data;
        buffer_error <= mem_rsp.error;
      end
    end
  end

  // Walk bounds and comparison sizes, one cycle after the job is taken
  always_comb begin
    compare_pages = (PAGE_SLOT_W + 1)'(page_of(end_seq) - compare_first) + 1'b1;
    data_first = current.req.seq[SEQ_W-1:$clog2(LINE_BYTES)];
    data_lines = end_seq[SEQ_W-1:$clog2(LINE_BYTES)] - data_first + 1'b1;
    if (is_ack && current.req.seq != current.req.span.scan_point) begin
      walk_end = page_of(current.req.seq);
    end else begin
      walk_end = scan_index + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------

  always_comb begin
    rsp = '0;
    rsp.engine = current.engine;
    rsp.rsp.cell_index = current.req.cell_index;
    rsp.rsp.retainer = current.req.span.retainer;
    rsp.rsp.scan_page = current.req.span.scan_page;
    rsp.rsp.ack_distance = current.req.span.ack_distance;
    if (is_compare) begin
      rsp.rsp.outcome = compare_error ? RET_ERROR : (compare_differ ? RET_DIFFER : RET_EQUAL);
    end else begin
      rsp.rsp.outcome = RET_DONE;
      if (is_ack) begin
        rsp.rsp.ack_distance = RET_DIST_W'(current.req.span.scan_point - current.req.seq);
      end else if (is_undo && !span_empty) begin
        rsp.rsp.ack_distance = undo_distance;
        rsp.rsp.scan_page    = undo_page;
      end else begin
        rsp.rsp.ack_distance = '0;
      end
      if (span_empty) begin
        rsp.rsp.retainer  = '0;
        rsp.rsp.scan_page = '0;
      end
    end
  end

  assign rsp_valid = rst_n && (state == READ_RESPOND);

  // The record gives the direction's scan point with its FIN
  hd_event_hdr_t             event_hdr;
  logic          [SEQ_W-1:0] record_scan_point;

  assign record_scan_point = current.req.span.scan_point + SEQ_W'(current.req.span.fin);

  always_comb begin
    event_hdr = '0;
    event_hdr.kind = EVENT_RELEASE;
    event_hdr.reason = 8'(RET_EVENT_REASON_AGE);
    event_hdr.flags = 16'(current.age.dir);
    event_hdr.slot = 32'(current.age.slot);
    event_hdr.flow_id = current.age.flow_id;
    event_hdr.time_ns = job_time;
    event_rec = '{
        hdr: event_hdr,
        body: EVENT_BODY_W'({freed_pages, record_scan_point, ack_point})
    };
  end

  assign event_valid = rst_n && (state == READ_EVENT);

endmodule
