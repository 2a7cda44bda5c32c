// =============================================================================
// hd_mem.sv: HBM master with an address-matched write queue
// =============================================================================

module hd_mem
  import hd_pkg::*;
  import hd_mem_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
           hd_mem_if.server                     ctx,
           hd_mem_if.server                     flow_table,
           hd_mem_if.server                     wb,
           hd_mem_if.server                     seg,
           hd_mem_if.server                     timer,
           hd_axi_if.master                     hbm,
    output logic                                read_error,
    output logic                                read_poisoned,
    output logic                                write_error,
    output logic            [ERROR_COUNT_W-1:0] poisoned_count,
    output logic                                hbm_read,
    output logic                                hbm_write,
    output logic            [OUTSTANDING_W-1:0] reads_outstanding
);

  // ---------------------------------------------------------------------------
  // Client ports as arrays
  // ---------------------------------------------------------------------------

  logic        [CLIENTS-1:0] port_req_valid;
  logic        [CLIENTS-1:0] port_req_ready;
  hd_mem_req_t [CLIENTS-1:0] port_req;
  logic        [CLIENTS-1:0] rsp_valid;
  logic        [CLIENTS-1:0] rsp_ready;
  hd_mem_rsp_t [CLIENTS-1:0] rsp;

  assign port_req_valid[CLIENT_CTX] = ctx.req_valid;
  assign port_req[CLIENT_CTX] = ctx.req;
  assign ctx.req_ready = port_req_ready[CLIENT_CTX];
  assign ctx.rsp_valid = rsp_valid[CLIENT_CTX];
  assign ctx.rsp = rsp[CLIENT_CTX];
  assign rsp_ready[CLIENT_CTX] = ctx.rsp_ready;

  assign port_req_valid[CLIENT_TABLE] = flow_table.req_valid;
  assign port_req[CLIENT_TABLE] = flow_table.req;
  assign flow_table.req_ready = port_req_ready[CLIENT_TABLE];
  assign flow_table.rsp_valid = rsp_valid[CLIENT_TABLE];
  assign flow_table.rsp = rsp[CLIENT_TABLE];
  assign rsp_ready[CLIENT_TABLE] = flow_table.rsp_ready;

  assign port_req_valid[CLIENT_WB] = wb.req_valid;
  assign port_req[CLIENT_WB] = wb.req;
  assign wb.req_ready = port_req_ready[CLIENT_WB];
  assign wb.rsp_valid = rsp_valid[CLIENT_WB];
  assign wb.rsp = rsp[CLIENT_WB];
  assign rsp_ready[CLIENT_WB] = wb.rsp_ready;

  assign port_req_valid[CLIENT_SEG] = seg.req_valid;
  assign port_req[CLIENT_SEG] = seg.req;
  assign seg.req_ready = port_req_ready[CLIENT_SEG];
  assign seg.rsp_valid = rsp_valid[CLIENT_SEG];
  assign seg.rsp = rsp[CLIENT_SEG];
  assign rsp_ready[CLIENT_SEG] = seg.rsp_ready;

  assign port_req_valid[CLIENT_TIMER] = timer.req_valid;
  assign port_req[CLIENT_TIMER] = timer.req;
  assign timer.req_ready = port_req_ready[CLIENT_TIMER];
  assign timer.rsp_valid = rsp_valid[CLIENT_TIMER];
  assign timer.rsp = rsp[CLIENT_TIMER];
  assign rsp_ready[CLIENT_TIMER] = timer.rsp_ready;

  // ---------------------------------------------------------------------------
  // Request slices
  // ---------------------------------------------------------------------------

  // Every client port ends in a register slice, so no ready of the arbiters
  // reaches a client. The slices keep the writes of a line, and the reads
  // behind them, in the order in which the clients' requests were taken.
  logic        [CLIENTS-1:0] req_valid;
  logic        [CLIENTS-1:0] req_ready;
  hd_mem_req_t [CLIENTS-1:0] req;

  hd_mem_order u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (port_req_valid),
      .in_ready (port_req_ready),
      .in_req   (port_req),
      .out_valid(req_valid),
      .out_ready(req_ready),
      .out_req  (req)
  );

  // ---------------------------------------------------------------------------
  // Accept: one write and one read per cycle
  // ---------------------------------------------------------------------------

  logic          [    CLIENTS-1:0] write_request;
  logic          [    CLIENTS-1:0] read_request;
  logic          [    CLIENTS-1:0] write_grant;
  logic          [    CLIENTS-1:0] read_grant;
  logic                            write_valid;
  logic                            read_valid;
  logic                            space_ok;
  logic          [      POOLS-1:0] pool_free;
  logic          [READ_SLOT_W-1:0] accept_slot;
  hd_mem_write_t                   write_req;
  hd_mem_read_t                    read_req;
  hd_mem_req_t                     write_source;
  hd_mem_req_t                     read_source;
  logic          [   CLIENT_W-1:0] write_client;
  logic          [   CLIENT_W-1:0] read_client;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_request
    assign write_request[c] = rst_n && req_valid[c] && req[c].write && space_ok;
    assign read_request[c] = rst_n && req_valid[c] && !req[c].write && pool_free[pool_of(
        hd_mem_client_e'(c)
    )];
  end

  hd_mem_arb u_write_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (write_request),
      .grant      (write_grant),
      .grant_valid(write_valid)
  );

  hd_mem_arb u_read_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (read_request),
      .grant      (read_grant),
      .grant_valid(read_valid)
  );

  assign req_ready = write_grant | read_grant;

  always_comb begin
    write_source = '0;
    read_source  = '0;
    write_client = '0;
    read_client  = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (write_grant[c]) begin
        write_source = write_source | req[c];
        write_client = write_client | CLIENT_W'(c);
      end
      if (read_grant[c]) begin
        read_source = read_source | req[c];
        read_client = read_client | CLIENT_W'(c);
      end
    end
  end

  assign write_req.client = hd_mem_client_e'(write_client);
  assign write_req.tag = write_source.tag;
  assign write_req.line = write_source.line;
  assign write_req.strobe = write_source.strobe;
  assign write_req.data = write_source.data;

  assign read_req.client = hd_mem_client_e'(read_client);
  assign read_req.tag = read_source.tag;
  assign read_req.line = read_source.line;
  assign read_req.lines_minus_one = read_source.lines_minus_one;
  assign read_req.slot = accept_slot;

  // ---------------------------------------------------------------------------
  // Write queue, tickets and poisoned table
  // ---------------------------------------------------------------------------

  logic                                                      ticket_space;
  logic           [       TICKET_W-1:0]                      ticket_free_index;
  logic                                                      ticket_write;
  logic           [       TICKET_W-1:0]                      ticket_write_index;
  hd_mem_client_e                                            ticket_client;
  logic           [          TAG_W-1:0]                      ticket_tag;
  logic           [        ENTRY_W-1:0]                      ticket_entry;
  logic                                                      ticket_phase;
  logic                                                      ticket_done;
  logic           [        ENTRY_W-1:0]                      ticket_done_entry;
  logic                                                      ticket_done_phase;
  logic                                                      ticket_done_error;

  logic                                                      poison_load;
  logic                                                      poison_insert;
  logic           [HBM_LINE_ADDR_W-1:0]                      poison_insert_line;
  logic           [     LINE_BYTES-1:0]                      poison_strobe;
  logic                                                      poison_room;
  logic           [       POISON_W-1:0]                      poison_insert_index;
  logic                                                      poison_mark;
  logic                                                      poison_wash;
  logic                                                      poison_clear;
  logic           [       POISON_W-1:0]                      poison_update_index;
  logic           [ POISON_ENTRIES-1:0]                      poison_valid;
  logic           [ POISON_ENTRIES-1:0][HBM_LINE_ADDR_W-1:0] poison_line;
  logic           [ POISON_ENTRIES-1:0][     LINE_BYTES-1:0] poison_lanes;
  logic           [         POISON_W:0]                      poison_count;

  logic           [        ENTRIES-1:0]                      entry_match;
  logic           [        ENTRIES-1:0][HBM_LINE_ADDR_W-1:0] entry_line;
  logic           [        ENTRIES-1:0]                      entry_full;
  logic           [        ENTRIES-1:0]                      entry_held;
  logic           [        ENTRIES-1:0]                      pin_add;
  logic                                                      pin_release;
  logic           [        ENTRY_W-1:0]                      pin_release_entry;
  logic           [         LINE_W-1:0]                      forward_data;
  logic           [     READ_SLOTS-1:0]                      hbm_busy;
  logic           [     READ_SLOTS-1:0][HBM_LINE_ADDR_W-1:0] hbm_first;
  logic           [     READ_SLOTS-1:0][                1:0] hbm_lines;
  logic           [     READ_SLOTS-1:0][      MAX_LINES-1:0] hbm_miss;
  logic           [     LINE_BYTES-1:0]                      forward_strobe;

  logic                                                      aw_valid;
  hd_mem_aw_t                                                aw;
  logic                                                      w_valid;
  hd_mem_w_t                                                 w;
  logic           [          ENTRY_W:0]                      held_count;

  hd_mem_wq u_wq (
      .clk                (clk),
      .rst_n              (rst_n),
      .write_valid        (write_valid),
      .write_req          (write_req),
      .space_ok           (space_ok),
      .ticket_space       (ticket_space),
      .ticket_free_index  (ticket_free_index),
      .ticket_write       (ticket_write),
      .ticket_write_index (ticket_write_index),
      .ticket_client      (ticket_client),
      .ticket_tag         (ticket_tag),
      .ticket_entry       (ticket_entry),
      .ticket_phase       (ticket_phase),
      .ticket_done        (ticket_done),
      .ticket_done_entry  (ticket_done_entry),
      .ticket_done_phase  (ticket_done_phase),
      .ticket_done_error  (ticket_done_error),
      .poison_load        (poison_load),
      .poison_insert      (poison_insert),
      .poison_insert_line (poison_insert_line),
      .poison_strobe      (poison_strobe),
      .poison_room        (poison_room),
      .poison_insert_index(poison_insert_index),
      .poison_mark        (poison_mark),
      .poison_wash        (poison_wash),
      .poison_clear       (poison_clear),
      .poison_update_index(poison_update_index),
      .poison_valid       (poison_valid),
      .poison_line        (poison_line),
      .poison_lanes       (poison_lanes),
      .entry_match        (entry_match),
      .entry_line         (entry_line),
      .entry_full         (entry_full),
      .entry_held         (entry_held),
      .pin_add            (pin_add),
      .pin_release        (pin_release),
      .pin_release_entry  (pin_release_entry),
      .read_busy          (hbm_busy),
      .read_first         (hbm_first),
      .read_lines         (hbm_lines),
      .read_miss          (hbm_miss),
      .forward_enable     (pin_release),
      .forward_entry      (pin_release_entry),
      .forward_data       (forward_data),
      .forward_strobe     (forward_strobe),
      .aw_valid           (aw_valid),
      .aw_ready           (hbm.awready),
      .aw                 (aw),
      .w_valid            (w_valid),
      .w_ready            (hbm.wready),
      .w                  (w),
      .b_valid            (hbm.bvalid),
      .b_ready            (hbm.bready),
      .b_id               (hbm.bid),
      .b_resp             (hbm.bresp),
      .write_error        (write_error),
      .held_count         (held_count)
  );

  hd_mem_poison u_poison (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (poison_load),
      .insert      (poison_insert),
      .insert_line (poison_insert_line),
      .strobe      (poison_strobe),
      .room        (poison_room),
      .insert_index(poison_insert_index),
      .mark        (poison_mark),
      .wash        (poison_wash),
      .clear       (poison_clear),
      .update_index(poison_update_index),
      .entry_valid (poison_valid),
      .entry_line  (poison_line),
      .entry_lanes (poison_lanes),
      .count       (poison_count)
  );

  logic           [CLIENTS-1:0] write_credit_return;
  logic                         write_push_valid;
  hd_mem_client_e               write_push_client;
  logic           [  TAG_W-1:0] write_push_tag;
  logic                         write_push_error;

  hd_mem_wrsp u_wrsp (
      .clk          (clk),
      .rst_n        (rst_n),
      .ticket_space (ticket_space),
      .free_index   (ticket_free_index),
      .write        (ticket_write),
      .write_index  (ticket_write_index),
      .write_client (ticket_client),
      .write_tag    (ticket_tag),
      .write_entry  (ticket_entry),
      .write_phase  (ticket_phase),
      .done         (ticket_done),
      .done_entry   (ticket_done_entry),
      .done_phase   (ticket_done_phase),
      .done_error   (ticket_done_error),
      .credit_return(write_credit_return),
      .push_valid   (write_push_valid),
      .push_client  (write_push_client),
      .push_tag     (write_push_tag),
      .push_error   (write_push_error)
  );

  assign hbm.awvalid = aw_valid;
  assign hbm.awid    = aw.id;
  assign hbm.awaddr  = aw.address;
  assign hbm.awlen   = 8'd0;
  assign hbm.awsize  = AXI_SIZE_LINE;
  assign hbm.awburst = AXI_BURST_INCR;
  assign hbm.wvalid  = w_valid;
  assign hbm.wdata   = w.data;
  assign hbm.wstrb   = w.strobe;
  assign hbm.wlast   = 1'b1;

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------

  logic                         lookup_valid;
  hd_mem_lookup_t               lookup;
  logic           [CLIENTS-1:0] read_credit_return;
  logic                         read_push_valid;
  hd_mem_client_e               read_push_client;
  hd_mem_rsp_t                  read_push_rsp;

  hd_mem_rcmp u_rcmp (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_valid  (read_valid),
      .read_req    (read_req),
      .entry_match (entry_match),
      .entry_line  (entry_line),
      .entry_full  (entry_full),
      .entry_held  (entry_held),
      .pin_add     (pin_add),
      .poison_valid(poison_valid),
      .poison_line (poison_line),
      .lookup_valid(lookup_valid),
      .lookup      (lookup)
  );

  hd_mem_rd u_rd (
      .clk              (clk),
      .rst_n            (rst_n),
      .pool_free        (pool_free),
      .accept           (read_valid),
      .accept_pool      (pool_of(read_req.client)),
      .accept_slot      (accept_slot),
      .accept_line      (read_req.line),
      .accept_lines     (read_req.lines_minus_one),
      .hbm_busy         (hbm_busy),
      .hbm_first        (hbm_first),
      .hbm_lines        (hbm_lines),
      .hbm_miss         (hbm_miss),
      .lookup_valid     (lookup_valid),
      .lookup           (lookup),
      .ar_valid         (hbm.arvalid),
      .ar_ready         (hbm.arready),
      .ar_id            (hbm.arid),
      .ar_address       (hbm.araddr),
      .ar_length        (hbm.arlen),
      .r_valid          (hbm.rvalid),
      .r_ready          (hbm.rready),
      .r_id             (hbm.rid),
      .r_data           (hbm.rdata),
      .r_resp           (hbm.rresp),
      .r_last           (hbm.rlast),
      .pin_release      (pin_release),
      .pin_release_entry(pin_release_entry),
      .forward_data     (forward_data),
      .forward_strobe   (forward_strobe),
      .credit_return    (read_credit_return),
      .push_valid       (read_push_valid),
      .push_client      (read_push_client),
      .push_rsp         (read_push_rsp),
      .read_error       (read_error),
      .read_poisoned    (read_poisoned),
      .read_issue       (hbm_read),
      .outstanding      (reads_outstanding)
  );

  assign hbm.arsize  = AXI_SIZE_LINE;
  assign hbm.arburst = AXI_BURST_INCR;

  // ---------------------------------------------------------------------------
  // Client responses
  // ---------------------------------------------------------------------------

  for (genvar c = 0; c < CLIENTS; c++) begin : g_port
    hd_mem_port u_port (
        .clk        (clk),
        .rst_n      (rst_n),
        .read_push  (read_push_valid && (read_push_client == hd_mem_client_e'(c))),
        .read_rsp   (read_push_rsp),
        .write_push (write_push_valid && (write_push_client == hd_mem_client_e'(c))),
        .write_tag  (write_push_tag),
        .write_error(write_push_error),
        .read_pop   (read_credit_return[c]),
        .write_pop  (write_credit_return[c]),
        .rsp_valid  (rsp_valid[c]),
        .rsp        (rsp[c]),
        .rsp_ready  (rsp_ready[c])
    );
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------

  assign hbm_write = aw_valid && hbm.awready;
  assign poisoned_count = ERROR_COUNT_W'(poison_count) + ERROR_COUNT_W'(held_count);

endmodule
