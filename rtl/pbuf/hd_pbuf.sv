// =============================================================================
// hd_pbuf.sv: frame store, page allocator and descriptor store
// =============================================================================

// Frames are written in 256-byte pages of four beats, chained in write order,
// and the frame handle is its first page. The store is 16 single-port banks.
// A read takes its bank in the cycle after it is accepted, and the egress read
// wins over an engine read of the same bank, which waits. The engine request
// that wins arbitration is registered first and accepted from the register.
// Ingress beats pass through the write queue and take the banks left over, so
// no read or write port is stalled by another in normal operation.
//
// Read-back frames of the segment store go through the same queue and pages
// as ingress. They never stall ingress: a read-back beat is taken only in a
// cycle in which the parser offers none and the queue is at most half full,
// and a reservation is granted only while it leaves INGRESS_RESERVE_PAGES
// free. Ingress may still take every page, so a reserved frame can wait for
// a page. The segment store reads frames as one more client of the engine
// read arbiter, so each of its reads takes an engine read slot.
module hd_pbuf
  import hd_pkg::*;
  import hd_pbuf_pkg::*;
#(
    parameter int WRITE_QUEUE_DEPTH = 16
) (
    input  logic                              clk,
    input  logic                              rst_n,
           hd_frame_wr_if.dst                 frame_wr,
           hd_desc_wr_if.dst                  desc_wr,
           hd_desc_rd_if.store                desc_rd_egress,
           hd_desc_rd_if.store                desc_rd_engine [   ENGINES],
           hd_frame_rd_if.store               frame_rd_egress,
           hd_frame_rd_if.store               frame_rd_engine[   ENGINES],
           hd_page_free_if.dst                page_free      [FREE_PORTS],
           hd_seg_pbuf_if.pbuf                seg_wr,
           hd_frame_rd_if.store               frame_rd_seg,
           hd_frame_rd_if.store               frame_rd_ret,
    output logic                [COUNT_W-1:0] pages_in_use,
    output logic                [COUNT_W-1:0] pages_free,
    output logic                [COUNT_W-1:0] pages_peak
);

  // The segment store and the retained store follow the engines on the
  // engine arbiter
  localparam int READERS = ENGINES + 2;
  localparam int READER_SEG = ENGINES;
  localparam int READER_RET = ENGINES + 1;
  localparam int READER_W = $clog2(READERS);

  // ---------------------------------------------------------------------------
  // Interface arrays as vectors
  // ---------------------------------------------------------------------------

  logic     [   ENGINES-1:0]               desc_req_valid;
  logic     [   ENGINES-1:0][HANDLE_W-1:0] desc_req_handle;
  logic     [   ENGINES-1:0]               desc_req_ready;
  logic     [   ENGINES-1:0]               desc_rsp_valid;
  logic     [  HANDLE_W-1:0]               desc_rsp_handle;
  hd_desc_t                                desc_rsp_desc;
  logic     [   READERS-1:0]               frame_req_valid;
  logic     [   READERS-1:0][  PAGE_W-1:0] frame_req_page;
  logic     [   READERS-1:0][  BEAT_W-1:0] frame_req_beat;
  logic     [   READERS-1:0]               frame_req_ready;
  logic     [   READERS-1:0]               frame_rsp_valid;
  logic     [    DATA_W-1:0]               frame_rsp_data;
  logic     [    PAGE_W-1:0]               frame_rsp_next;
  logic     [FREE_PORTS-1:0]               free_valid;
  logic     [FREE_PORTS-1:0][HANDLE_W-1:0] free_handle;
  logic     [FREE_PORTS-1:0]               free_ready;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    assign desc_req_valid[engine] = desc_rd_engine[engine].req_valid;
    assign desc_req_handle[engine] = desc_rd_engine[engine].req_handle;
    assign desc_rd_engine[engine].req_ready = desc_req_ready[engine];
    assign desc_rd_engine[engine].rsp_valid = desc_rsp_valid[engine];
    assign desc_rd_engine[engine].rsp_handle = desc_rsp_handle;
    assign desc_rd_engine[engine].rsp_desc = desc_rsp_desc;

    assign frame_req_valid[engine] = frame_rd_engine[engine].req_valid;
    assign frame_req_page[engine] = frame_rd_engine[engine].req_page;
    assign frame_req_beat[engine] = frame_rd_engine[engine].req_beat;
    assign frame_rd_engine[engine].req_ready = frame_req_ready[engine];
    assign frame_rd_engine[engine].rsp_valid = frame_rsp_valid[engine];
    assign frame_rd_engine[engine].rsp_data = frame_rsp_data;
    assign frame_rd_engine[engine].rsp_next_page = frame_rsp_next;
  end

  assign frame_req_valid[READER_SEG] = frame_rd_seg.req_valid;
  assign frame_req_page[READER_SEG] = frame_rd_seg.req_page;
  assign frame_req_beat[READER_SEG] = frame_rd_seg.req_beat;
  assign frame_rd_seg.req_ready = frame_req_ready[READER_SEG];
  assign frame_rd_seg.rsp_valid = frame_rsp_valid[READER_SEG];
  assign frame_rd_seg.rsp_data = frame_rsp_data;
  assign frame_rd_seg.rsp_next_page = frame_rsp_next;

  assign frame_req_valid[READER_RET] = frame_rd_ret.req_valid;
  assign frame_req_page[READER_RET] = frame_rd_ret.req_page;
  assign frame_req_beat[READER_RET] = frame_rd_ret.req_beat;
  assign frame_rd_ret.req_ready = frame_req_ready[READER_RET];
  assign frame_rd_ret.rsp_valid = frame_rsp_valid[READER_RET];
  assign frame_rd_ret.rsp_data = frame_rsp_data;
  assign frame_rd_ret.rsp_next_page = frame_rsp_next;

  for (genvar port = 0; port < FREE_PORTS; port++) begin : g_free
    assign free_valid[port] = page_free[port].valid;
    assign free_handle[port] = page_free[port].handle;
    assign page_free[port].ready = free_ready[port];
  end

  // ---------------------------------------------------------------------------
  // Ingress
  // ---------------------------------------------------------------------------

  localparam int QUEUE_COUNT_W = $clog2(WRITE_QUEUE_DEPTH + 1);

  logic                     head_valid;
  logic [       PAGE_W-1:0] head_page;
  logic                     queue_room;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic                     pending_valid;
  logic                     in_frame;
  logic [       BEAT_W-1:0] write_beat;
  logic [       PAGE_W-1:0] write_page;
  logic                     open_page;
  logic                     write_ready;
  logic                     ingress_accept;

  // A beat that opens a page needs the head page. Only the ready port sees
  // the reset, to keep it out of the page and queue logic; a beat taken in
  // reset changes no state that the reset sets.
  assign open_page = write_beat == '0;
  assign write_ready = queue_room && (!open_page || head_valid);
  assign frame_wr.ready = rst_n && write_ready;
  assign frame_wr.handle = head_page;
  assign ingress_accept = frame_wr.valid && write_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame   <= 1'b0;
      write_beat <= '0;
    end else if (ingress_accept) begin
      in_frame   <= !frame_wr.last;
      write_beat <= frame_wr.last ? '0 : write_beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ingress_accept) begin
      write_page <= open_page ? head_page : write_page;
    end
  end

  // ---------------------------------------------------------------------------
  // Read-back reservation
  // ---------------------------------------------------------------------------

  localparam int RESERVE_W = COUNT_W + 2;

  logic                 reserve_accept;
  logic [  COUNT_W-1:0] reserved;
  logic [RESERVE_W-1:0] pages_needed;
  logic                 back_take;

  // Pages promised to read-back are not yet taken, so they count as used
  assign pages_needed = RESERVE_W'(reserved) + RESERVE_W'(seg_wr.res_pages) +
      RESERVE_W'(INGRESS_RESERVE_PAGES);
  assign seg_wr.res_ready = rst_n && RESERVE_W'(pages_free) >= pages_needed;
  assign reserve_accept = seg_wr.res_valid && seg_wr.res_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
    end else begin
      reserved <= reserved + (reserve_accept ? COUNT_W'(seg_wr.res_pages) : '0) -
          COUNT_W'(back_take);
    end
  end

  // ---------------------------------------------------------------------------
  // Read-back writes
  // ---------------------------------------------------------------------------

  logic                back_in_frame;
  logic [  BEAT_W-1:0] back_beat;
  logic [  PAGE_W-1:0] back_page;
  logic [HANDLE_W-1:0] back_handle;
  logic                back_open;
  logic                back_links_two;
  logic                ingress_links_two;
  logic                back_room;
  logic                back_ready;
  logic                back_accept;
  logic                back_desc;
  logic [HANDLE_W-1:0] back_last_handle;

  // The read-back writes only in a cycle in which the parser offers no beat,
  // and only while the write queue is at most half full, so ingress never
  // finds the queue taken by it. Its last beat also waits for a cycle without
  // a parser descriptor, because the descriptor store has one write port.
  //
  // A read-back beat waits while the pending chain entry is held. One that
  // makes two entries also waits while the next ingress beat could make two
  // of its own (it would open a page inside a frame). One pending entry then
  // always suffices.
  assign back_open = back_beat == '0;
  assign back_links_two = back_open && back_in_frame && seg_wr.wr_last;
  assign ingress_links_two = in_frame && open_page;
  assign back_room = queue_count <= QUEUE_COUNT_W'(WRITE_QUEUE_DEPTH / 2);
  assign back_ready = rst_n && !frame_wr.valid && back_room && (!back_open || head_valid) &&
      !pending_valid && !(back_links_two && ingress_links_two) &&
      !(seg_wr.wr_last && desc_wr.valid);
  assign seg_wr.wr_ready = back_ready;
  assign seg_wr.wr_handle = head_page;
  assign back_accept = seg_wr.wr_valid && back_ready;
  assign back_take = back_accept && back_open;
  assign back_desc = back_accept && seg_wr.wr_last;
  assign back_last_handle = back_in_frame ? back_handle : head_page;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      back_in_frame <= 1'b0;
      back_beat     <= '0;
    end else if (back_accept) begin
      back_in_frame <= !seg_wr.wr_last;
      back_beat     <= seg_wr.wr_last ? '0 : back_beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (back_accept) begin
      back_page <= back_open ? head_page : back_page;
    end
    if (back_accept && !back_in_frame) begin
      back_handle <= head_page;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat of this cycle
  // ---------------------------------------------------------------------------

  logic              accept;
  logic              take;
  logic [PAGE_W-1:0] beat_page;
  logic [BEAT_W-1:0] beat_index;
  logic [PAGE_W-1:0] chain_page;
  logic              chain_open;
  logic              beat_last;

  assign accept = ingress_accept || back_accept;
  assign take = (ingress_accept && open_page) || back_take;
  assign beat_page = back_accept ? (back_open ? head_page : back_page) :
      (open_page ? head_page : write_page);
  assign beat_index = back_accept ? back_beat : write_beat;
  assign chain_page = back_accept ? back_page : write_page;
  assign chain_open = back_accept ? back_in_frame : in_frame;
  assign beat_last = back_accept ? seg_wr.wr_last : frame_wr.last;

  // ---------------------------------------------------------------------------
  // Chain entries
  // ---------------------------------------------------------------------------

  // A beat can both open a page and end its frame, which makes two entries in
  // one cycle. The second waits in the pending register. For ingress alone it
  // is always written before the next frame needs the slot, because the next
  // frame's first beat makes no entry unless that frame is a single beat, and
  // a single beat makes one entry only. The read-back keeps to the same rule
  // through its ready.
  logic                    chain_new;
  logic                    mark_new;
  pbuf_link_t              chain_entry;
  pbuf_link_t              mark_entry;
  logic       [PAGE_W-1:0] pending_page;
  pbuf_link_t              pending_entry;
  logic                    link_write;
  logic       [PAGE_W-1:0] link_page;
  pbuf_link_t              link_entry;

  assign chain_new = take && chain_open;
  assign mark_new = accept && beat_last;
  assign chain_entry = '{last: 1'b0, next: head_page};
  assign mark_entry = '{last: 1'b1, next: '0};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid <= 1'b0;
      link_write    <= 1'b0;
    end else begin
      pending_valid <= pending_valid ? (chain_new || mark_new) : (chain_new && mark_new);
      link_write    <= pending_valid || chain_new || mark_new;
    end
  end

  always_ff @(posedge clk) begin
    if (pending_valid) begin
      link_page  <= pending_page;
      link_entry <= pending_entry;
    end else if (chain_new) begin
      link_page  <= chain_page;
      link_entry <= chain_entry;
    end else begin
      link_page  <= beat_page;
      link_entry <= mark_entry;
    end
    if (pending_valid ? chain_new : (chain_new && mark_new)) begin
      pending_page  <= pending_valid ? chain_page : beat_page;
      pending_entry <= pending_valid ? chain_entry : mark_entry;
    end else if (pending_valid && mark_new) begin
      pending_page  <= beat_page;
      pending_entry <= mark_entry;
    end
  end

  // ---------------------------------------------------------------------------
  // Allocator
  // ---------------------------------------------------------------------------

  // The walked page is read by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic              walk_valid;
  logic [PAGE_W-1:0] walk_page;
  /* verilator lint_on UNUSEDSIGNAL */

  hd_pbuf_alloc u_alloc (
      .clk         (clk),
      .rst_n       (rst_n),
      .take        (take),
      .head_valid  (head_valid),
      .head_page   (head_page),
      .link_write  (link_write),
      .link_page   (link_page),
      .link_entry  (link_entry),
      .pending_valid(pending_valid),
      .pending_page(pending_page),
      .pending_entry(pending_entry),
      .free_valid  (free_valid),
      .free_handle (free_handle),
      .free_ready  (free_ready),
      .walk_valid  (walk_valid),
      .walk_page   (walk_page),
      .pages_in_use(pages_in_use),
      .pages_free  (pages_free),
      .pages_peak  (pages_peak)
  );

  // ---------------------------------------------------------------------------
  // Read requests
  // ---------------------------------------------------------------------------

  localparam int QUERY_EGRESS = 0;
  localparam int QUERY_ENGINE = 1;

  logic [         1:0]             query_hit;
  logic [         1:0][PAGE_W-1:0] query_page;
  logic [         1:0][BEAT_W-1:0] query_beat;
  logic                            egress_accept;
  logic [  BANK_W-1:0]             egress_bank;
  logic [ READERS-1:0]             engine_grant;
  logic [READER_W-1:0]             grant_index;
  logic                            grant_valid;
  logic [  PAGE_W-1:0]             grant_page;
  logic [  BEAT_W-1:0]             grant_beat;
  logic                            slice_ready;
  logic                            grant_take;
  logic                            engine_valid;
  logic [READER_W-1:0]             engine_index;
  logic [  PAGE_W-1:0]             engine_page;
  logic [  BEAT_W-1:0]             engine_beat;
  logic [  BANK_W-1:0]             engine_bank;
  logic                            engine_accept;

  // A read of a beat still in the write queue waits for it
  assign frame_rd_egress.req_ready = rst_n && !query_hit[QUERY_EGRESS];
  assign egress_accept = frame_rd_egress.req_valid && frame_rd_egress.req_ready;
  assign egress_bank = bank_of(frame_rd_egress.req_page[BANK_W-1:0], frame_rd_egress.req_beat);

  hd_arb_rr #(
      .N(READERS)
  ) u_frame_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (frame_req_valid),
      .advance    (grant_take),
      .grant      (engine_grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // One-hot select, so no index passes the last engine
  always_comb begin
    grant_page = '0;
    grant_beat = '0;
    for (int reader = 0; reader < READERS; reader++) begin
      grant_page |= engine_grant[reader] ? frame_req_page[reader] : '0;
      grant_beat |= engine_grant[reader] ? frame_req_beat[reader] : '0;
    end
  end

  assign grant_take = rst_n && grant_valid && slice_ready;
  assign frame_req_ready = grant_take ? engine_grant : '0;

  // The granted request is registered before the write queue lookup and the
  // bank check, so the arbiter and the lookup are in separate cycles
  hd_reg_slice #(
      .WIDTH(READER_W + PAGE_W + BEAT_W)
  ) u_engine_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grant_take),
      .in_ready (slice_ready),
      .in_data  ({grant_index, grant_page, grant_beat}),
      .out_valid(engine_valid),
      .out_ready(engine_accept),
      .out_data ({engine_index, engine_page, engine_beat})
  );

  // An egress request to the same bank holds the engine read back even while
  // it waits on the write queue, so the egress lookup stays off the path into
  // the engine slice
  assign engine_bank = bank_of(engine_page[BANK_W-1:0], engine_beat);
  assign engine_accept = engine_valid && !query_hit[QUERY_ENGINE] &&
      !(frame_rd_egress.req_valid && engine_bank == egress_bank);

  assign query_page[QUERY_EGRESS] = frame_rd_egress.req_page;
  assign query_beat[QUERY_EGRESS] = frame_rd_egress.req_beat;
  assign query_page[QUERY_ENGINE] = engine_page;
  assign query_beat[QUERY_ENGINE] = engine_beat;

  // ---------------------------------------------------------------------------
  // Chain tables for the readers
  // ---------------------------------------------------------------------------

  // The tables are written a cycle after the allocator's list, from a
  // register of their own, so the link register that the forwarding reads
  // does not also drive the table macros. A chain entry reaches the tables up
  // to three cycles after the beat that opens the next page, so a read in
  // that window takes it from the pipeline.
  logic                          table_write;
  logic [PAGE_W-1:0]             table_page;
  logic [PAGE_W-1:0]             table_next;
  logic [       1:0]             forward_valid;
  logic [       1:0][PAGE_W-1:0] forward_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_write <= 1'b0;
    end else begin
      table_write <= link_write;
    end
  end

  always_ff @(posedge clk) begin
    table_page <= link_page;
    table_next <= link_entry.next;
  end

  always_comb begin
    for (int query = 0; query < 2; query++) begin
      forward_valid[query] = 1'b1;
      if (chain_new && chain_page == query_page[query]) begin
        forward_next[query] = head_page;
      end else if (pending_valid && !pending_entry.last && pending_page == query_page[query]) begin
        forward_next[query] = pending_entry.next;
      end else if (link_write && !link_entry.last && link_page == query_page[query]) begin
        forward_next[query] = link_entry.next;
      end else begin
        forward_valid[query] = table_write && table_page == query_page[query];
        forward_next[query]  = table_next;
      end
    end
  end

  logic [PAGE_W-1:0] egress_link;
  logic [PAGE_W-1:0] engine_link;

  hd_ram_2r1w #(
      .WIDTH(PAGE_W),
      .DEPTH(PAGES)
  ) u_links (
      .clk           (clk),
      .write_enable  (table_write),
      .write_address (table_page),
      .write_data    (table_next),
      .read_enable_a (egress_accept),
      .read_address_a(frame_rd_egress.req_page),
      .read_data_a   (egress_link),
      .read_enable_b (engine_accept),
      .read_address_b(engine_page),
      .read_data_b   (engine_link)
  );

  // ---------------------------------------------------------------------------
  // Read pipelines
  // ---------------------------------------------------------------------------

  logic [ BANKS-1:0][DATA_W-1:0] bank_data;
  logic                          egress_read;
  logic [BANK_W-1:0]             egress_read_bank;
  logic [ ROW_W-1:0]             egress_read_row;
  logic                          engine_read;
  logic [BANK_W-1:0]             engine_read_bank;
  logic [ ROW_W-1:0]             engine_read_row;
  logic                          engine_rsp_any;

  hd_pbuf_rd u_egress_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .accept       (egress_accept),
      .page         (frame_rd_egress.req_page),
      .beat         (frame_rd_egress.req_beat),
      .read_valid   (egress_read),
      .read_bank    (egress_read_bank),
      .read_row     (egress_read_row),
      .forward_valid(forward_valid[QUERY_EGRESS]),
      .forward_next (forward_next[QUERY_EGRESS]),
      .link_next    (egress_link),
      .bank_data    (bank_data),
      .rsp_valid    (frame_rd_egress.rsp_valid),
      .rsp_data     (frame_rd_egress.rsp_data),
      .rsp_next_page(frame_rd_egress.rsp_next_page)
  );

  hd_pbuf_rd u_engine_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .accept       (engine_accept),
      .page         (engine_page),
      .beat         (engine_beat),
      .read_valid   (engine_read),
      .read_bank    (engine_read_bank),
      .read_row     (engine_read_row),
      .forward_valid(forward_valid[QUERY_ENGINE]),
      .forward_next (forward_next[QUERY_ENGINE]),
      .link_next    (engine_link),
      .bank_data    (bank_data),
      .rsp_valid    (engine_rsp_any),
      .rsp_data     (frame_rsp_data),
      .rsp_next_page(frame_rsp_next)
  );

  // The reader index follows its request down the pipeline
  logic [READER_W-1:0] engine_owner[3];

  always_ff @(posedge clk) begin
    if (engine_accept) begin
      engine_owner[0] <= engine_index;
    end
    engine_owner[1] <= engine_owner[0];
    engine_owner[2] <= engine_owner[1];
  end

  always_comb begin
    for (int reader = 0; reader < READERS; reader++) begin
      frame_rsp_valid[reader] = engine_rsp_any && engine_owner[2] == READER_W'(reader);
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------

  logic        [BANKS-1:0]             busy;
  logic        [      1:0]             issue_valid;
  logic        [      1:0][BANK_W-1:0] issue_bank;
  logic        [BANKS-1:0]             bank_write;
  logic        [BANKS-1:0]             bank_write_first;
  logic        [BANKS-1:0][ ROW_W-1:0] bank_write_row;
  logic        [      1:0][DATA_W-1:0] issue_data;
  pbuf_write_t                         push_entry;

  assign push_entry = '{
          page: beat_page,
          beat: beat_index,
          data: back_accept ? seg_wr.wr_data : frame_wr.data
      };

  hd_pbuf_wq #(
      .DEPTH(WRITE_QUEUE_DEPTH)
  ) u_write_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .push            (accept),
      .push_entry      (push_entry),
      .room            (queue_room),
      .read_take       ({engine_accept, egress_accept}),
      .read_take_bank  ({engine_bank, egress_bank}),
      .issue_valid     (issue_valid),
      .issue_bank      (issue_bank),
      .bank_write      (bank_write),
      .bank_write_first(bank_write_first),
      .bank_write_row  (bank_write_row),
      .issue_data      (issue_data),
      .query_page      (query_page),
      .query_beat      (query_beat),
      .query_hit       (query_hit),
      .count           (queue_count)
  );

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic             egress_here;
    logic             engine_here;
    logic [ROW_W-1:0] row;

    assign egress_here = egress_read && egress_read_bank == BANK_W'(bank);
    assign engine_here = engine_read && engine_read_bank == BANK_W'(bank);
    assign busy[bank]  = egress_here || engine_here;

    always_comb begin
      if (egress_here) begin
        row = egress_read_row;
      end else if (engine_here) begin
        row = engine_read_row;
      end else begin
        row = bank_write_row[bank];
      end
    end

    hd_ram_sp #(
        .WIDTH(DATA_W),
        .DEPTH(BANK_ROWS)
    ) u_ram (
        .clk       (clk),
        .enable    (egress_here || engine_here || bank_write[bank]),
        .write     (bank_write[bank]),
        .address   (row),
        .write_data(bank_write_first[bank] ? issue_data[0] : issue_data[1]),
        .read_data (bank_data[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Descriptor store
  // ---------------------------------------------------------------------------

  hd_pbuf_desc u_desc (
      .clk              (clk),
      .rst_n            (rst_n),
      .write_valid      (desc_wr.valid || back_desc),
      .write_handle     (back_desc ? back_last_handle : desc_wr.handle),
      .write_desc       (back_desc ? seg_wr.wr_desc : desc_wr.desc),
      .egress_req_valid (desc_rd_egress.req_valid),
      .egress_req_handle(desc_rd_egress.req_handle),
      .egress_req_ready (desc_rd_egress.req_ready),
      .egress_rsp_valid (desc_rd_egress.rsp_valid),
      .egress_rsp_handle(desc_rd_egress.rsp_handle),
      .egress_rsp_desc  (desc_rd_egress.rsp_desc),
      .engine_req_valid (desc_req_valid),
      .engine_req_handle(desc_req_handle),
      .engine_req_ready (desc_req_ready),
      .engine_rsp_valid (desc_rsp_valid),
      .engine_rsp_handle(desc_rsp_handle),
      .engine_rsp_desc  (desc_rsp_desc)
  );

endmodule
