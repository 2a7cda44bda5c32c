// =============================================================================
// hd_ret_write.sv: appends, page-table entries and masked data lines
// =============================================================================

// Appends stream through without a gap between frames. The issue side reads
// each frame's beats from the first one that holds payload, or from beat 0
// when the payload passes the first page, because only beat 0 of a page
// returns the next page. The writer takes the beats in order, writes the
// page-table entries first, and turns each pair of beats into one stream line.
module hd_ret_write
  import hd_pkg::*;
  import hd_ret_pkg::*;
#(
    parameter int BEAT_DEPTH = 8,
    parameter int JOB_DEPTH  = 4
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic           [HBM_LINE_ADDR_W-1:0] data_base_line,
    input  logic           [HBM_LINE_ADDR_W-1:0] table_base_line,
    // Jobs
    input  logic                                 job_valid,
    output logic                                 job_ready,
    input  ret_write_job_t                       job,
    // Memory writes
    output logic                                 mem_valid,
    input  logic                                 mem_ready,
    output hd_mem_req_t                          mem_req,
    // Frame reads
    output logic                                 rd_req_valid,
    input  logic                                 rd_req_ready,
    output logic           [         PAGE_W-1:0] rd_req_page,
    output logic           [         BEAT_W-1:0] rd_req_beat,
    input  logic                                 rd_rsp_valid,
    input  logic           [         DATA_W-1:0] rd_rsp_data,
    input  logic           [         PAGE_W-1:0] rd_rsp_next_page,
    // Responses
    output logic                                 rsp_valid,
    input  logic                                 rsp_ready,
    output ret_response_t                        rsp
);

  localparam int BYTE_W = $clog2(BEAT_BYTES);
  localparam int BEATS_W = LEN_W - BYTE_W + 1;
  localparam int COUNT_W = $clog2(BEAT_DEPTH + 1);
  localparam int JOB_COUNT_W = $clog2(JOB_DEPTH + 1);
  localparam int ENTRY_SHIFT = $clog2(ENTRIES_PER_LINE);
  localparam int PAGE_BEAT_W = $clog2(BEATS_PER_PAGE);

  // Frame geometry of a job
  typedef struct packed {
    ret_write_job_t     job;
    logic               start_before;
    logic [BEATS_W-1:0] start_beat;
    logic [BYTE_W-1:0]  shift;
    logic [BEATS_W-1:0] last_line;
    logic [BYTE_W-1:0]  first_byte;
    logic [BYTE_W-1:0]  last_byte;
  } plan_t;

  typedef struct packed {
    logic               link;
    logic               last;
    logic [BEATS_W-1:0] index;
  } beat_tag_t;

  typedef struct packed {
    logic               last;
    logic [BEATS_W-1:0] index;
  } beat_place_t;

  // ---------------------------------------------------------------------------
  // Job plan
  // ---------------------------------------------------------------------------

  plan_t             plan_in;
  logic  [LEN_W+1:0] shifted;
  logic  [SEQ_W-1:0] end_seq;
  logic  [LEN_W-1:0] frame_end;

  assign frame_end = job.req.offset + job.req.length - 1'b1;
  assign end_seq = job.req.seq + SEQ_W'(job.req.length) - 1'b1;
  assign shifted   = (LEN_W + 2)'(job.req.offset) + (LEN_W + 2)'(BEAT_BYTES) -
      (LEN_W + 2)'(job.req.seq[BYTE_W-1:0]);

  always_comb begin
    plan_in              = '0;
    plan_in.job          = job;
    plan_in.start_before = shifted < (LEN_W + 2)'(BEAT_BYTES);
    plan_in.start_beat   = BEATS_W'(shifted >> BYTE_W) - 1'b1;
    plan_in.shift        = shifted[BYTE_W-1:0];
    plan_in.last_line    = BEATS_W'(end_seq[SEQ_W-1:BYTE_W] - job.req.seq[SEQ_W-1:BYTE_W]);
    plan_in.first_byte   = job.req.seq[BYTE_W-1:0];
    plan_in.last_byte    = end_seq[BYTE_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // Frame reads
  // ---------------------------------------------------------------------------

  logic                        issue_active;
  logic      [    BEATS_W-1:0] issue_last_beat;
  logic      [    BEATS_W-1:0] last_beat_in;
  logic      [    BEATS_W-1:0] issue_beat;
  logic      [     PAGE_W-1:0] issue_page;
  logic                        issue_wait;
  logic                        link_valid;
  logic      [     PAGE_W-1:0] link_page;
  logic      [    COUNT_W-1:0] inflight;
  logic      [    COUNT_W-1:0] beat_count;
  logic                        beat_credit;
  logic                        issue;
  logic                        issue_last;
  logic                        plan_room;
  logic                        plan_push;
  beat_tag_t                   issue_tag;
  beat_tag_t                   rsp_tag;
  logic                        multi_page;
  // The queues can't overflow, because reads wait for credit
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        tag_valid;
  logic                        tag_room;
  logic      [    COUNT_W-1:0] tag_count;
  logic                        beat_room;
  logic      [JOB_COUNT_W-1:0] plan_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // A job is taken when the last read of the one before is issued
  assign job_ready = rst_n && plan_room && (!issue_active || (issue && issue_last));
  assign plan_push = job_valid && job_ready;
  assign last_beat_in = BEATS_W'(frame_end >> BYTE_W);
  assign multi_page = last_beat_in >= BEATS_W'(BEATS_PER_PAGE);

  assign beat_credit = (COUNT_W + 1)'(inflight) + (COUNT_W + 1)'(beat_count) <
      (COUNT_W + 1)'(BEAT_DEPTH);
  assign rd_req_valid = rst_n && issue_active && beat_credit && (!issue_wait || link_valid);
  assign rd_req_page = issue_wait ? link_page : issue_page;
  assign rd_req_beat = issue_beat[PAGE_BEAT_W-1:0];
  assign issue = rd_req_valid && rd_req_ready;
  assign issue_last = issue_beat == issue_last_beat;
  assign issue_tag.link = (issue_beat[PAGE_BEAT_W-1:0] == '0) &&
      (issue_last_beat > issue_beat + BEATS_W'(BEATS_PER_PAGE - 1));
  assign issue_tag.last = issue_last;
  assign issue_tag.index = issue_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_active <= 1'b0;
      issue_wait   <= 1'b0;
      link_valid   <= 1'b0;
      inflight     <= '0;
    end else begin
      if (plan_push) begin
        issue_active <= 1'b1;
        issue_wait   <= 1'b0;
      end else if (issue && issue_last) begin
        issue_active <= 1'b0;
      end else if (issue) begin
        issue_wait <= issue_beat[PAGE_BEAT_W-1:0] == PAGE_BEAT_W'(BEATS_PER_PAGE - 1);
      end
      if (issue && issue_wait) begin
        link_valid <= 1'b0;
      end else if (rd_rsp_valid && rsp_tag.link) begin
        link_valid <= 1'b1;
      end
      inflight <= inflight + COUNT_W'(issue) - COUNT_W'(rd_rsp_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (plan_push) begin
      issue_last_beat <= last_beat_in;
      issue_page <= PAGE_W'(job.req.handle);
      issue_beat <= multi_page ? '0 : BEATS_W'(job.req.offset >> BYTE_W);
    end else if (issue) begin
      issue_beat <= issue_beat + 1'b1;
      if (issue_wait) begin
        issue_page <= link_page;
      end
    end
    if (rd_rsp_valid && rsp_tag.link) begin
      link_page <= rd_rsp_next_page;
    end
  end

  hd_fifo #(
      .WIDTH($bits(beat_tag_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (tag_room),
      .in_data  (issue_tag),
      .out_valid(tag_valid),
      .out_ready(rd_rsp_valid),
      .out_data (rsp_tag),
      .count    (tag_count)
  );

  // ---------------------------------------------------------------------------
  // Beats and plans in order
  // ---------------------------------------------------------------------------

  logic                     beat_valid;
  logic                     beat_pop;
  beat_place_t              beat_tag;
  logic        [DATA_W-1:0] beat_data;
  logic                     plan_valid;
  logic                     plan_pop;
  plan_t                    plan_out;

  hd_fifo #(
      .WIDTH($bits(beat_place_t) + DATA_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_rsp_valid),
      .in_ready (beat_room),
      .in_data  ({rsp_tag.last, rsp_tag.index, rd_rsp_data}),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data ({beat_tag, beat_data}),
      .count    (beat_count)
  );

  hd_fifo #(
      .WIDTH($bits(plan_t)),
      .DEPTH(JOB_DEPTH)
  ) u_plans (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (plan_push),
      .in_ready (plan_room),
      .in_data  (plan_in),
      .out_valid(plan_valid),
      .out_ready(plan_pop),
      .out_data (plan_out),
      .count    (plan_count)
  );

  // ---------------------------------------------------------------------------
  // Writer
  // ---------------------------------------------------------------------------

  logic                      active;
  plan_t                     current;
  logic  [   NEW_PAGE_W-1:0] entry_index;
  logic                      entry_old;
  logic  [   NEW_PAGE_W-1:0] entry_count;
  logic  [   NEW_PAGE_W-1:0] entry_slot;
  logic                      entries_left;
  logic  [      BEATS_W-1:0] line_index;
  logic  [       DATA_W-1:0] previous;
  logic                      flush;
  logic                      beat_early;
  logic                      beat_first;
  logic                      beat_line;
  logic                      beat_close;
  logic  [     2*DATA_W-1:0] pair;
  logic                      line_out;
  logic                      line_fire;
  logic                      line_last;
  logic                      entry_fire;
  logic                      rsp_room;
  logic                      rsp_push;
  logic                      done;
  logic  [  RET_ENTRY_W-1:0] entry;
  logic  [   RET_PAGE_W-1:0] entry_page;
  logic  [      ENTRY_W-1:0] entry_word;
  logic  [LINE_NUMBER_W-1:0] line_number;
  logic  [ PAGE_INDEX_W-1:0] line_page_index;
  logic  [ PAGE_INDEX_W-1:0] scan_index;
  logic  [  PAGE_SLOT_W-1:0] new_offset;
  logic  [   RET_PAGE_W-1:0] line_page;
  logic  [   LINE_BYTES-1:0] line_mask;
  logic                      first_out;

  // The next plan is taken in the cycle the current one finishes
  assign plan_pop = plan_valid && (!active || done);
  // The scan page is found from the state line and never through the table,
  // so its entry is written only when an append moves the scan point past it.
  // An append that stays in one page writes no entry.
  assign entry_old = current.job.req.span.scan_page != '0 && current.job.new_count != '0;
  assign entry_count = current.job.new_count == '0 ? '0 :
      current.job.new_count - 1'b1 + NEW_PAGE_W'(entry_old);
  assign entries_left = active && (entry_index != entry_count);

  // Beat classes: before the line window, its first beat, or a line
  assign beat_early = !current.start_before && (beat_tag.index < current.start_beat);
  assign beat_first = !current.start_before && (beat_tag.index == current.start_beat);
  assign beat_line = !beat_early && !beat_first;

  // A payload that ends in its first beat fills a single line, which is
  // written from that beat at once instead of from a flush a cycle later
  assign beat_close = beat_valid && beat_first && beat_tag.last;

  assign line_out = active && !entries_left && (flush || (beat_valid && beat_line) || beat_close);
  assign line_last = line_index == current.last_line;
  assign line_fire = line_out && mem_ready && (!line_last || rsp_room);
  assign entry_fire = entries_left && mem_ready;
  assign beat_pop = active && !entries_left && !flush && beat_valid &&
      ((!beat_line && !beat_close) || line_fire);
  assign done = line_fire && line_last;
  assign rsp_push = done;

  always_comb begin
    if (flush) pair = {DATA_W'(0), previous};
    else if (beat_close) pair = {DATA_W'(0), beat_data};
    else pair = {beat_data, previous};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      flush  <= 1'b0;
    end else begin
      if (plan_pop) begin
        active <= 1'b1;
      end else if (done) begin
        active <= 1'b0;
      end
      if (done) begin
        flush <= 1'b0;
      end else if (beat_pop && beat_tag.last && !(beat_line && line_last)) begin
        flush <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (plan_pop) begin
      current     <= plan_out;
      entry_index <= '0;
      line_index  <= '0;
      line_number <= plan_out.job.req.seq[SEQ_W-1:BYTE_W];
      previous    <= '0;
    end else begin
      if (entry_fire) begin
        entry_index <= entry_index + 1'b1;
      end
      if (line_fire) begin
        line_index  <= line_index + 1'b1;
        line_number <= line_number + 1'b1;
      end
      if (beat_pop) begin
        previous <= beat_data;
      end
    end
  end

  // Addresses
  assign entry = RET_ENTRY_W'(current.job.new_first - PAGE_INDEX_W'(entry_old) +
      PAGE_INDEX_W'(entry_index));
  assign entry_slot = entry_index - NEW_PAGE_W'(entry_old);
  assign entry_page = (entry_old && entry_index == '0) ? current.job.req.span.scan_page :
      current.job.new_pages[entry_slot[PAGE_SLOT_W-1:0]];

  always_comb begin
    entry_word = '0;
    entry_word[ENTRY_VALID] = 1'b1;
    entry_word[RET_PAGE_W-1:0] = entry_page;
  end
  assign scan_index = page_of(current.job.req.span.scan_point - 1'b1);
  assign line_page_index = line_number[LINE_NUMBER_W-1:PAGE_LINE_SHIFT];
  assign new_offset = PAGE_SLOT_W'(line_page_index - current.job.new_first);
  assign line_page = (current.job.req.span.scan_page != '0 && line_page_index == scan_index) ?
      current.job.req.span.scan_page : current.job.new_pages[new_offset];
  assign first_out = line_index == '0;

  always_comb begin
    for (int lane = 0; lane < LINE_BYTES; lane++) begin
      line_mask[lane] = (!first_out || BYTE_W'(lane) >= current.first_byte) &&
          (!line_last || BYTE_W'(lane) <= current.last_byte);
    end
  end

  always_comb begin
    mem_req = '0;
    mem_req.write = 1'b1;
    mem_req.group_last = 1'b1;
    if (entries_left) begin
      mem_req.line = table_base_line + HBM_LINE_ADDR_W'({current.job.retainer, TABLE_LINE_SHIFT'(0)}) +
          HBM_LINE_ADDR_W'(entry[RET_ENTRY_W-1:ENTRY_SHIFT]);
      mem_req.strobe = LINE_BYTES'({(ENTRY_W / 8) {1'b1}}) << ((ENTRY_W / 8) * entry[ENTRY_SHIFT-1:0]);
      mem_req.data = LINE_W'(entry_word) << (ENTRY_W * entry[ENTRY_SHIFT-1:0]);
    end else begin
      mem_req.line = data_base_line + HBM_LINE_ADDR_W'({line_page, PAGE_LINE_SHIFT'(0)}) +
          HBM_LINE_ADDR_W'(line_number[PAGE_LINE_SHIFT-1:0]);
      mem_req.strobe = line_mask;
      mem_req.data = DATA_W'(pair >> {current.shift, 3'b000});
    end
  end

  assign mem_valid = rst_n && (entries_left || (line_out && (!line_last || rsp_room)));

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  ret_response_t rsp_in;
  // Level for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [JOB_COUNT_W-1:0] rsp_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rsp_in = '{engine: current.job.engine, rsp: current.job.rsp};

  hd_fifo #(
      .WIDTH($bits(ret_response_t)),
      .DEPTH(JOB_DEPTH)
  ) u_responses (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_push),
      .in_ready (rsp_room),
      .in_data  (rsp_in),
      .out_valid(rsp_valid),
      .out_ready(rsp_ready),
      .out_data (rsp),
      .count    (rsp_count)
  );

endmodule
