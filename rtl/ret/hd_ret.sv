// =============================================================================
// hd_ret.sv: retained store of forwarded TCP payload
// =============================================================================

module hd_ret
  import hd_pkg::*;
  import hd_ret_pkg::*;
#(
    parameter int ENGINE_COUNT = ENGINES,
    parameter int PAGE_BITS    = RET_PAGE_BITS,
    parameter int POOL         = 16,
    parameter int WRITE_JOBS   = 4,
    parameter int READ_JOBS    = 32
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    clear,
           hd_ret_req_if.store                      req          [ENGINE_COUNT],
           hd_ret_age_if.store                      age,
           hd_frame_rd_if.client                    frame_rd,
           hd_mem_if.client                         mem,
           hd_event_if.src                          events,
    // The base is line aligned
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 [  HBM_ADDR_W-1:0] retain_base,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 [    RET_PAGE_W:0] retain_pages,
    input  logic                 [RET_WINDOW_W-1:0] retain_window,
    input  logic                 [      TIME_W-1:0] time_ns,
    output logic                                    ready,
    output hd_ret_stat_t                            stats
);

  localparam int SOURCES = ENGINE_COUNT + 1;
  localparam int SOURCE_W = $clog2(SOURCES);
  localparam int POOL_COUNT_W = $clog2(POOL + 1);
  localparam int COMPARE_COUNT_W = $clog2(RET_COMPARES + 1);
  localparam int WRITE_COUNT_W = $clog2(WRITE_JOBS + 1);
  localparam int READ_COUNT_W = $clog2(READ_JOBS + 1);

  // ---------------------------------------------------------------------------
  // Regions
  // ---------------------------------------------------------------------------

  logic [HBM_LINE_ADDR_W-1:0] data_base_line;
  logic [HBM_LINE_ADDR_W-1:0] table_base_line;
  logic [        PAGE_BITS:0] page_limit;

  always_ff @(posedge clk) begin
    data_base_line <= retain_base[HBM_ADDR_W-1:HBM_ADDR_W-HBM_LINE_ADDR_W];
    table_base_line <= retain_base[HBM_ADDR_W-1:HBM_ADDR_W-HBM_LINE_ADDR_W] +
        HBM_LINE_ADDR_W'({retain_pages, PAGE_LINE_SHIFT'(0)});
  end

  assign page_limit = retain_pages > (RET_PAGE_W + 1)'(1 << PAGE_BITS) ?
      (PAGE_BITS + 1)'(1 << PAGE_BITS) : (PAGE_BITS + 1)'(retain_pages);

  // ---------------------------------------------------------------------------
  // Pages and retainers
  // ---------------------------------------------------------------------------

  logic [POOL_COUNT_W-1:0]                 pool_count;
  logic [  NEW_PAGE_W-1:0]                 pool_take;
  logic [  PAGE_SLOTS-1:0][RET_PAGE_W-1:0] pool_out;
  logic                                    page_spare;
  logic                                    retainer_valid;
  logic                                    retainer_take;
  logic [   PAGE_BITS-1:0]                 retainer_next;
  logic                                    retainer_spare;
  logic                                    free_valid;
  logic                                    free_ready;
  logic                                    free_retainer;
  logic [  RET_PAGE_W-1:0]                 free_index;

  hd_ret_pool #(
      .PAGE_BITS(PAGE_BITS),
      .POOL     (POOL)
  ) u_pool (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .limit         (page_limit),
      .ready         (ready),
      .pool_count    (pool_count),
      .pool_take     (pool_take),
      .pool_out      (pool_out),
      .page_spare    (page_spare),
      .retainer_valid(retainer_valid),
      .retainer_take (retainer_take),
      .retainer_next (retainer_next),
      .retainer_spare(retainer_spare),
      .free_valid    (free_valid),
      .free_ready    (free_ready),
      .free_retainer (free_retainer),
      .free_index    (free_index)
  );

  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------

  logic        [      SOURCES-1:0] source_valid;
  logic        [      SOURCES-1:0] source_grant;
  logic        [     SOURCE_W-1:0] source_index;
  logic                            source_any;
  hd_ret_req_t [(1<<SOURCE_W)-1:0] source_req;
  logic                            intake_open;
  logic                            intake_valid;
  logic        [     SOURCE_W-1:0] intake_source;
  hd_ret_req_t                     intake_req;
  hd_ret_age_t                     intake_age;
  logic                            decide_open;

  for (genvar engine = 0; engine < ENGINE_COUNT; engine++) begin : g_source
    assign source_valid[engine] = req[engine].req_valid;
    assign source_req[engine] = req[engine].req;
    assign req[engine].req_ready = rst_n && ready && intake_open && source_grant[engine];
  end

  assign source_valid[ENGINE_COUNT] = age.valid;

  // The age port asks for a release of the span it carries
  always_comb begin
    for (int source = ENGINE_COUNT; source < (1 << SOURCE_W); source++) begin
      source_req[source] = '0;
    end
    source_req[ENGINE_COUNT].op   = RET_RELEASE;
    source_req[ENGINE_COUNT].span = age.rel.span;
  end
  assign age.ready = rst_n && ready && intake_open && source_grant[ENGINE_COUNT];

  hd_arb_rr #(
      .N(SOURCES)
  ) u_intake_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ready ? source_valid : '0),
      .advance    (intake_open && source_any),
      .grant      (source_grant),
      .grant_index(source_index),
      .grant_valid(source_any)
  );

  assign intake_open = !intake_valid || decide_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      intake_valid <= 1'b0;
    end else if (intake_open) begin
      intake_valid <= source_any && ready;
    end
  end

  always_ff @(posedge clk) begin
    if (intake_open && source_any) begin
      intake_source <= source_index;
      intake_age    <= age.rel;
      intake_req    <= source_req[source_index];
    end
  end

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------

  logic                           decide_valid;
  logic        [    SOURCE_W-1:0] decide_source;
  hd_ret_req_t                    decide_req;
  hd_ret_age_t                    decide_age;
  logic        [PAGE_INDEX_W-1:0] decide_touched;
  logic        [PAGE_INDEX_W-1:0] decide_need;
  logic        [PAGE_INDEX_W-1:0] decide_first;
  logic                           decide_aged;
  logic                           decide_quiet_ack;

  // Span arithmetic of the request in the intake register
  logic        [       SEQ_W-1:0] intake_ack;
  logic        [       SEQ_W-1:0] intake_end;
  logic        [PAGE_INDEX_W-1:0] intake_first;

  assign intake_ack = intake_req.span.scan_point - SEQ_W'(intake_req.span.ack_distance);
  assign intake_end = intake_req.seq + SEQ_W'(intake_req.length) - 1'b1;
  assign intake_first = intake_req.span.scan_page != '0 ? page_of(
      intake_req.span.scan_point - 1'b1
  ) + 1'b1 : page_of(
      intake_req.span.scan_point
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decide_valid <= 1'b0;
    end else if (decide_open) begin
      decide_valid <= intake_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_open && intake_valid) begin
      decide_source <= intake_source;
      decide_req <= intake_req;
      decide_age <= intake_age;
      decide_aged <= intake_source == SOURCE_W'(ENGINE_COUNT);
      decide_touched <= page_of(intake_end) - page_of(intake_ack) + 1'b1;
      decide_need <= page_of(intake_end) - intake_first + 1'b1;
      decide_first <= intake_first;
      // An acknowledgement that stays in its page and keeps the span frees
      // nothing, so the decision answers it without the read side
      decide_quiet_ack <= intake_req.op == RET_ACK &&
          (intake_req.span.retainer == '0 || intake_req.span.ack_distance == '0 ||
           (intake_req.seq != intake_req.span.scan_point &&
            page_of(
          intake_req.seq
      ) == page_of(
          intake_ack
      )));
    end
  end

  // Outcome
  typedef enum logic [1:0] {
    DISPOSE_RESPOND = 2'd0,
    DISPOSE_WRITE   = 2'd1,
    DISPOSE_READ    = 2'd2
  } dispose_e;

  dispose_e                              dispose;
  hd_ret_outcome_e                       decide_outcome;
  logic            [   RET_WINDOW_W-1:0] window;
  logic                                  need_retainer;
  logic            [     NEW_PAGE_W-1:0] need_count;
  logic                                  pages_short;
  logic                                  retainer_short;
  logic                                  decide_wait;
  logic            [COMPARE_COUNT_W-1:0] compares;
  logic                                  write_room;
  logic                                  read_room;
  logic                                  respond_room;
  logic                                  dispose_fire;

  assign window = retain_window == '0 ? RET_WINDOW_W'(1) : retain_window;
  assign need_retainer = decide_req.span.retainer == '0;
  assign need_count = decide_need > PAGE_INDEX_W'(NEW_PAGES) ? '0 : NEW_PAGE_W'(decide_need);
  assign pages_short = POOL_COUNT_W'(need_count) > pool_count;
  assign retainer_short = need_retainer && !retainer_valid;

  // An append that finds its pool short while the bitmap still holds free
  // indices waits for the refill. FULL is kept for a store with no page or
  // retainer left, because a pool drained by a burst of appends that open
  // spans would otherwise refuse frames with nearly every page free.
  always_comb begin
    dispose = DISPOSE_READ;
    decide_outcome = RET_DONE;
    decide_wait = 1'b0;
    if (!decide_aged && decide_req.op == RET_ACK && decide_quiet_ack) begin
      dispose = DISPOSE_RESPOND;
    end else if (!decide_aged && decide_req.op == RET_APPEND) begin
      dispose = DISPOSE_RESPOND;
      if (decide_req.length == '0) begin
        decide_outcome = RET_DONE;
      end else if (decide_touched > PAGE_INDEX_W'(window)) begin
        decide_outcome = RET_WINDOW;
      end else if (decide_need > PAGE_INDEX_W'(NEW_PAGES) ||
                   (pages_short && !page_spare) || (retainer_short && !retainer_spare)) begin
        decide_outcome = RET_FULL;
      end else begin
        dispose = DISPOSE_WRITE;
        decide_wait = pages_short || retainer_short;
      end
    end else if (!decide_aged && decide_req.op == RET_COMPARE) begin
      if (decide_req.length == '0) begin
        dispose = DISPOSE_RESPOND;
        decide_outcome = RET_EQUAL;
      end else if (compares >= COMPARE_COUNT_W'(RET_COMPARES)) begin
        dispose = DISPOSE_RESPOND;
        decide_outcome = RET_BUSY;
      end
    end
  end

  always_comb begin
    case (dispose)
      DISPOSE_RESPOND: dispose_fire = respond_room;
      DISPOSE_WRITE:   dispose_fire = write_room && !decide_wait;
      default:         dispose_fire = read_room;
    endcase
  end

  assign decide_open = rst_n && (!decide_valid || dispose_fire);
  assign pool_take = (decide_valid && dispose == DISPOSE_WRITE && dispose_fire) ? need_count : '0;
  assign retainer_take = decide_valid && dispose == DISPOSE_WRITE && dispose_fire && need_retainer;

  // Append job
  ret_write_job_t write_in;

  always_comb begin
    write_in = '0;
    write_in.engine = ENGINE_W'(decide_source);
    write_in.req = decide_req;
    write_in.retainer = need_retainer ? RET_PAGE_W'(retainer_next) : decide_req.span.retainer;
    write_in.new_count = need_count;
    write_in.new_first = decide_first;
    write_in.new_pages = pool_out;
    write_in.rsp = '{
        cell_index: decide_req.cell_index,
        outcome: RET_DONE,
        retainer: write_in.retainer,
        scan_page: need_count == '0 ? decide_req.span.scan_page : pool_out[need_count-1'b1],
        ack_distance: decide_req.span.ack_distance + RET_DIST_W'(decide_req.length)
    };
  end

  // Read job
  ret_read_job_t read_in;

  assign read_in = '{
          engine: ENGINE_W'(decide_source),
          aged: decide_aged,
          req: decide_req,
          age: decide_age
      };

  // ---------------------------------------------------------------------------
  // Job queues and executors
  // ---------------------------------------------------------------------------

  logic                               write_valid;
  logic                               write_ready;
  ret_write_job_t                     write_job;
  // Levels for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [WRITE_COUNT_W-1:0] write_count;
  logic           [ READ_COUNT_W-1:0] read_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               read_valid;
  logic                               read_ready;
  ret_read_job_t                      read_job;
  logic                               write_push;
  logic                               read_push;

  assign write_push = decide_valid && dispose == DISPOSE_WRITE && dispose_fire;
  assign read_push  = decide_valid && dispose == DISPOSE_READ && read_room;

  hd_fifo #(
      .WIDTH($bits(ret_write_job_t)),
      .DEPTH(WRITE_JOBS)
  ) u_write_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (write_push),
      .in_ready (write_room),
      .in_data  (write_in),
      .out_valid(write_valid),
      .out_ready(write_ready),
      .out_data (write_job),
      .count    (write_count)
  );

  hd_fifo #(
      .WIDTH($bits(ret_read_job_t)),
      .DEPTH(READ_JOBS)
  ) u_read_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_push),
      .in_ready (read_room),
      .in_data  (read_in),
      .out_valid(read_valid),
      .out_ready(read_ready),
      .out_data (read_job),
      .count    (read_count)
  );

  logic compare_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compares <= '0;
    end else begin
      compares <= compares + COMPARE_COUNT_W'(read_push && !decide_aged &&
          decide_req.op == RET_COMPARE) - COMPARE_COUNT_W'(compare_done);
    end
  end

  // Ports of the write side (0) and the readers (1 on)
  localparam int PORTS = READERS + 1;
  localparam int PORT_W = $clog2(PORTS);
  localparam int PORT_SLOTS = 1 << PORT_W;

  // Memory requests
  logic                         write_mem_valid;
  logic                         write_mem_ready;
  hd_mem_req_t                  write_mem_req;
  logic        [     PORTS-1:0] mem_request;
  hd_mem_req_t [PORT_SLOTS-1:0] mem_reqs;
  logic        [     PORTS-1:0] mem_grant;
  logic        [    PORT_W-1:0] mem_index;
  logic                         mem_any;

  hd_ret_pick #(
      .N(PORTS)
  ) u_mem_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(mem_request),
      .ready  (mem.req_ready),
      .valid  (mem_any),
      .index  (mem_index),
      .grant  (mem_grant)
  );

  assign mem_request[0] = write_mem_valid;
  assign mem_reqs[0] = write_mem_req;
  assign write_mem_ready = mem_grant[0];
  assign mem.req_valid = rst_n && mem_any;
  assign mem.req = mem_reqs[mem_index];
  assign mem.rsp_ready = 1'b1;

  // Frame port, shared beat by beat; each response goes to the port that
  // asked, in request order
  logic                              write_rd_valid;
  logic                              write_rd_ready;
  logic [    PAGE_W-1:0]             write_rd_page;
  logic [    BEAT_W-1:0]             write_rd_beat;
  logic [     PORTS-1:0]             frame_request;
  logic [PORT_SLOTS-1:0][PAGE_W-1:0] frame_pages;
  logic [PORT_SLOTS-1:0][BEAT_W-1:0] frame_beats;
  logic [     PORTS-1:0]             frame_grant;
  logic [    PORT_W-1:0]             frame_index;
  logic                              frame_any;
  logic [    PORT_W-1:0]             owner;
  // Each port reads only against its own credit, so the owners never overflow
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              owner_valid;
  logic                              owner_room;
  logic [           5:0]             owner_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hd_ret_pick #(
      .N(PORTS)
  ) u_frame_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(frame_request),
      .ready  (frame_rd.req_ready),
      .valid  (frame_any),
      .index  (frame_index),
      .grant  (frame_grant)
  );

  assign frame_request[0] = write_rd_valid;
  assign frame_pages[0] = write_rd_page;
  assign frame_beats[0] = write_rd_beat;
  assign write_rd_ready = frame_grant[0];
  assign frame_rd.req_valid = rst_n && frame_any;
  assign frame_rd.req_page = frame_pages[frame_index];
  assign frame_rd.req_beat = frame_beats[frame_index];

  hd_fifo #(
      .WIDTH(PORT_W),
      .DEPTH(8 * PORTS)
  ) u_owners (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (frame_rd.req_valid && frame_rd.req_ready),
      .in_ready (owner_room),
      .in_data  (frame_index),
      .out_valid(owner_valid),
      .out_ready(frame_rd.rsp_valid),
      .out_data (owner),
      .count    (owner_count)
  );

  for (genvar port = PORTS; port < PORT_SLOTS; port++) begin : g_spare_port
    assign mem_reqs[port] = '0;
    assign frame_pages[port] = '0;
    assign frame_beats[port] = '0;
  end

  // Write side
  logic          write_rsp_valid;
  logic          write_rsp_ready;
  ret_response_t write_rsp;

  hd_ret_write u_write (
      .clk             (clk),
      .rst_n           (rst_n),
      .data_base_line  (data_base_line),
      .table_base_line (table_base_line),
      .job_valid       (write_valid),
      .job_ready       (write_ready),
      .job             (write_job),
      .mem_valid       (write_mem_valid),
      .mem_ready       (write_mem_ready),
      .mem_req         (write_mem_req),
      .rd_req_valid    (write_rd_valid),
      .rd_req_ready    (write_rd_ready),
      .rd_req_page     (write_rd_page),
      .rd_req_beat     (write_rd_beat),
      .rd_rsp_valid    (frame_rd.rsp_valid && owner == '0),
      .rd_rsp_data     (frame_rd.rsp_data),
      .rd_rsp_next_page(frame_rd.rsp_next_page),
      .rsp_valid       (write_rsp_valid),
      .rsp_ready       (write_rsp_ready),
      .rsp             (write_rsp)
  );

  // Read side
  logic          read_rsp_valid;
  ret_response_t read_rsp;
  // Idle readers for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic          readers_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  hd_ret_readers #(
      .PORT_W(PORT_W)
  ) u_readers (
      .clk                (clk),
      .rst_n              (rst_n),
      .data_base_line     (data_base_line),
      .table_base_line    (table_base_line),
      .time_ns            (time_ns),
      .job_valid          (read_valid),
      .job_ready          (read_ready),
      .job                (read_job),
      .mem_request        (mem_request[PORTS-1:1]),
      .mem_grant          (mem_grant[PORTS-1:1]),
      .mem_reqs           (mem_reqs[PORTS-1:1]),
      .mem_rsp_valid      (mem.rsp_valid),
      .mem_rsp            (mem.rsp),
      .frame_request      (frame_request[PORTS-1:1]),
      .frame_grant        (frame_grant[PORTS-1:1]),
      .frame_pages        (frame_pages[PORTS-1:1]),
      .frame_beats        (frame_beats[PORTS-1:1]),
      .frame_rsp_valid    (frame_rd.rsp_valid),
      .frame_owner        (owner),
      .frame_rsp_data     (frame_rd.rsp_data),
      .frame_rsp_next_page(frame_rd.rsp_next_page),
      .read_rsp_valid     (read_rsp_valid),
      .read_rsp           (read_rsp),
      .free_valid         (free_valid),
      .free_ready         (free_ready),
      .free_retainer      (free_retainer),
      .free_index         (free_index),
      .event_valid        (events.valid),
      .event_ready        (events.ready),
      .event_rec          (events.event_rec),
      .idle               (readers_idle)
  );

  assign compare_done = read_rsp_valid && (read_rsp.rsp.outcome == RET_EQUAL ||
      read_rsp.rsp.outcome == RET_DIFFER || read_rsp.rsp.outcome == RET_ERROR);

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  logic          respond_valid;
  ret_response_t respond;
  logic          respond_taken;
  logic          write_clash;
  logic          respond_clash;

  assign respond_room = !respond_valid || respond_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      respond_valid <= 1'b0;
    end else if (decide_valid && dispose == DISPOSE_RESPOND && respond_room) begin
      respond_valid <= 1'b1;
    end else if (respond_taken) begin
      respond_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_valid && dispose == DISPOSE_RESPOND && respond_room) begin
      respond <= '{
          engine: ENGINE_W'(decide_source),
          rsp: '{
              cell_index: decide_req.cell_index,
              outcome: decide_outcome,
              retainer: decide_req.span.retainer,
              scan_page: decide_req.span.scan_page,
              ack_distance:
              (
              !decide_aged && decide_req.op == RET_ACK
              ) ?
              RET_DIST_W'(decide_req.span.scan_point - decide_req.seq)
              :
              decide_req.span.ack_distance
          }
      };
    end
  end

  // One response per engine and cycle: the read side first, then the write side
  assign write_clash = read_rsp_valid && (read_rsp.engine == write_rsp.engine);
  assign write_rsp_ready = !write_clash;
  assign respond_clash = (read_rsp_valid && (read_rsp.engine == respond.engine)) ||
      (write_rsp_valid && (write_rsp.engine == respond.engine));
  assign respond_taken = respond_valid && !respond_clash;

  for (genvar engine = 0; engine < ENGINE_COUNT; engine++) begin : g_response
    always_comb begin
      req[engine].rsp_valid = 1'b0;
      req[engine].rsp = read_rsp.rsp;
      if (!rst_n) begin
        req[engine].rsp_valid = 1'b0;
      end else if (read_rsp_valid && read_rsp.engine == ENGINE_W'(engine)) begin
        req[engine].rsp_valid = 1'b1;
      end else if (write_rsp_valid && write_rsp.engine == ENGINE_W'(engine)) begin
        req[engine].rsp_valid = 1'b1;
        req[engine].rsp = write_rsp.rsp;
      end else if (respond_valid && respond.engine == ENGINE_W'(engine)) begin
        req[engine].rsp_valid = 1'b1;
        req[engine].rsp = respond.rsp;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stats <= '0;
    end else begin
      stats.window_drop <= decide_valid && dispose == DISPOSE_RESPOND && respond_room &&
          decide_outcome == RET_WINDOW;
      stats.full_drop <= decide_valid && dispose == DISPOSE_RESPOND && respond_room &&
          decide_outcome == RET_FULL;
      stats.busy_drop <= decide_valid && dispose == DISPOSE_RESPOND && respond_room &&
          decide_outcome == RET_BUSY;
      stats.conflict <= read_rsp_valid && read_rsp.rsp.outcome == RET_DIFFER;
      stats.release_event <= events.valid && events.ready;
      stats.mem_error <= mem.rsp_valid && mem.rsp.error;
    end
  end

endmodule
