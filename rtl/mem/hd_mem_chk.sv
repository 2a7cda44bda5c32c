// =============================================================================
// hd_mem_chk.sv: AXI master rules and queue invariants of hd_mem
// =============================================================================

module hd_mem_chk
  import hd_pkg::*;
  import hd_mem_pkg::*;
(
    input logic                                                     clk,
    input logic                                                     rst_n,
    // AXI master
    input logic                                                     awvalid,
    input logic                                                     awready,
    input logic          [       HBM_ID_W-1:0]                      awid,
    input logic          [     HBM_ADDR_W-1:0]                      awaddr,
    input logic          [                7:0]                      awlen,
    input logic          [                2:0]                      awsize,
    input logic          [                1:0]                      awburst,
    input logic                                                     wvalid,
    input logic                                                     wready,
    input logic          [         LINE_W-1:0]                      wdata,
    input logic          [     LINE_BYTES-1:0]                      wstrb,
    input logic                                                     wlast,
    input logic                                                     bready,
    input logic                                                     arvalid,
    input logic                                                     arready,
    input logic          [       HBM_ID_W-1:0]                      arid,
    input logic          [     HBM_ADDR_W-1:0]                      araddr,
    input logic          [                7:0]                      arlen,
    input logic          [                2:0]                      arsize,
    input logic          [                1:0]                      arburst,
    input logic                                                     rready,
    // Client ports
    input logic          [        CLIENTS-1:0]                      req_valid,
    input hd_mem_req_t   [        CLIENTS-1:0]                      req,
    input logic          [        CLIENTS-1:0]                      req_ready,
    input logic          [        CLIENTS-1:0]                      rsp_valid,
    input logic          [        CLIENTS-1:0]                      rsp_ready,
    input hd_mem_rsp_t   [        CLIENTS-1:0]                      rsp,
    // Write queue
    input hd_mem_entry_e [        ENTRIES-1:0]                      entry_state,
    input logic          [        ENTRIES-1:0][          PIN_W-1:0] entry_pins,
    input logic          [        ENTRIES-1:0][HBM_LINE_ADDR_W-1:0] entry_line,
    input logic          [        ENTRIES-1:0]                      pin_add,
    input logic                                                     pin_release,
    input logic          [        ENTRY_W-1:0]                      pin_release_entry,
    input logic                                                     w1_valid,
    input logic          [        ENTRIES-1:0]                      w1_cam_hit,
    input logic                                                     w1_same_as_w2,
    input logic                                                     w1_free_found,
    input logic                                                     b0_valid,
    input logic          [        ENTRY_W-1:0]                      b0_entry,
    input logic                                                     w2_valid,
    input logic          [        ENTRIES-1:0]                      w2_target_onehot,
    input logic                                                     issue_fire,
    input logic          [HBM_LINE_ADDR_W-1:0]                      issue_line,
    input logic          [     READ_SLOTS-1:0]                      read_busy,
    input logic          [     READ_SLOTS-1:0][HBM_LINE_ADDR_W-1:0] read_first,
    input logic          [     READ_SLOTS-1:0][                1:0] read_lines,
    input logic          [     READ_SLOTS-1:0][      MAX_LINES-1:0] read_miss,
    input logic          [        ENTRIES-1:0]                      issue_request,
    input logic          [        ENTRIES-1:0]                      issue_pending,
    // Reads
    input logic                                                     lookup_valid,
    input logic          [    READ_SLOT_W-1:0]                      lookup_slot,
    input logic                                                     ar_fifo_push,
    input logic                                                     ar_fifo_in_ready,
    input logic          [        CLIENTS-1:0]                      read_push,
    input logic          [        CLIENTS-1:0]                      read_fifo_ready,
    input logic          [        CLIENTS-1:0]                      write_push,
    input logic          [        CLIENTS-1:0]                      write_fifo_ready,
    input logic                                                     rb_valid,
    input logic          [    READ_SLOT_W-1:0]                      rb_slot,
    input logic          [     READ_SLOTS-1:0]                      slot_free,
    input logic                                                     ticket_write,
    input logic                                                     ticket_space,
    input logic          [     READ_SLOTS-1:0]                      read_slot_done,
    input logic          [     READ_SLOTS-1:0]                      read_slot_fits,
    input logic          [     READ_SLOTS-1:0][       CLIENT_W-1:0] read_slot_client,
    input logic          [     READ_SLOTS-1:0][                1:0] read_slot_lines,
    input logic          [        CLIENTS-1:0][  READ_CREDIT_W-1:0] read_available
);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  always_comb begin
    if (!rst_n) begin
      assert (!awvalid && !wvalid && !arvalid)
      else $error("AXI valid asserted in reset");
      assert (req_ready == '0)
      else $error("request ready asserted in reset");
    end
  end

  // ---------------------------------------------------------------------------
  // AXI master handshakes
  // ---------------------------------------------------------------------------

  property held_stable(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_aw_held :
  assert property (held_stable(awvalid, awready, {awid, awaddr, awlen, awsize, awburst}))
  else $error("AW changed while stalled");

  a_w_held :
  assert property (held_stable(wvalid, wready, {wdata, wstrb, wlast}))
  else $error("W changed while stalled");

  a_ar_held :
  assert property (held_stable(arvalid, arready, {arid, araddr, arlen, arsize, arburst}))
  else $error("AR changed while stalled");

  a_aw_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awlen == 8'd0 && awsize == AXI_SIZE_LINE && awburst == AXI_BURST_INCR &&
      awaddr[5:0] == '0)
  else $error("AW is not one aligned 64-byte beat");

  a_w_form :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wlast)
  else $error("W without WLAST");

  a_ar_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> arlen <= 8'd3 && arsize == AXI_SIZE_LINE && arburst == AXI_BURST_INCR &&
      araddr[5:0] == '0)
  else $error("AR outside 1 to 4 aligned 64-byte beats");

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> {1'b0, araddr[11:6]} + {1'b0, arlen[5:0]} < 7'd64)
  else $error("AR burst crosses a 4 KB boundary");

  a_ready_up :
  assert property (@(posedge clk) rst_n |-> bready && rready)
  else $error("B or R stalled");

  // ---------------------------------------------------------------------------
  // Client responses
  // ---------------------------------------------------------------------------

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    a_req_4k :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[c] && !req[c].write |->
        {1'b0, req[c].line[5:0]} + {5'b0, req[c].lines_minus_one} < 7'd64)
    else $error("read request of client %0d crosses a 4 KB boundary", c);

    a_rsp_held :
    assert property (held_stable(rsp_valid[c], rsp_ready[c], rsp[c]))
    else $error("response of client %0d changed while stalled", c);

    a_read_room :
    assert property (@(posedge clk) disable iff (!rst_n) read_push[c] |-> read_fifo_ready[c])
    else $error("read response FIFO of client %0d overflows", c);

    a_write_room :
    assert property (@(posedge clk) disable iff (!rst_n) write_push[c] |-> write_fifo_ready[c])
    else $error("write response FIFO of client %0d overflows", c);
  end

  // ---------------------------------------------------------------------------
  // Write queue
  // ---------------------------------------------------------------------------

  a_w1_unique :
  assert property (@(posedge clk) disable iff (!rst_n) w1_valid |-> $onehot0(w1_cam_hit))
  else $error("two queue entries hold one line");

  a_w1_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      w1_valid && !w1_same_as_w2 && w1_cam_hit == '0 |-> w1_free_found)
  else $error("write allocation without a free entry");

  a_w2_target :
  assert property (@(posedge clk) disable iff (!rst_n) w2_valid |-> $onehot(w2_target_onehot))
  else $error("write without exactly one target entry");

  a_w2_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !w2_valid |-> w2_target_onehot == '0)
  else $error("entry merged without a write");

  // Coverage by plain distance, apart from the block compare of the design
  for (genvar s = 0; s < READ_SLOTS; s++) begin : g_read_order
    logic [HBM_LINE_ADDR_W-1:0] distance;

    assign distance = issue_line - read_first[s];

    a_write_behind_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_fire && read_busy[s] && (distance <= HBM_LINE_ADDR_W'(read_lines[s])) |->
        !read_miss[s][distance[LINE_INDEX_W-1:0]])
    else $error("write to line %0h issued while read slot %0d waits for it", issue_line, s);
  end

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      b0_valid |-> entry_state[b0_entry] inside {ENTRY_FLIGHT, ENTRY_DIRTY})
  else $error("write response for entry %0d not in flight", b0_entry);

  a_release_pinned :
  assert property (@(posedge clk) disable iff (!rst_n)
      pin_release |-> entry_pins[pin_release_entry] != '0 || pin_add[pin_release_entry])
  else $error("pin released on an unpinned entry");

  a_ticket_room :
  assert property (@(posedge clk) disable iff (!rst_n) ticket_write |-> $past(ticket_space, 2))
  else $error("write accepted without a ticket");

  // Every active entry holds its own line; checked when a write lands
  always_ff @(posedge clk) begin
    if (rst_n && w2_valid) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (entry_state[e] != ENTRY_FREE) begin
          for (int f = e + 1; f < ENTRIES; f++) begin
            if (entry_state[f] != ENTRY_FREE) begin
              assert (entry_line[e] != entry_line[f])
              else $error("entries %0d and %0d hold line %0h", e, f, entry_line[e]);
            end
          end
        end
      end
    end
  end

  // The registered requests are those of the current states
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    a_issue_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_request[e] == ((entry_state[e] == ENTRY_WAIT) && !issue_pending[e]))
    else $error("issue request of entry %0d disagrees with its state", e);

    a_pin_range :
    assert property (@(posedge clk) disable iff (!rst_n) entry_pins[e] <= PIN_W'(READ_SLOTS))
    else $error("pin count of entry %0d out of range", e);

    a_free_unpinned :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_state[e] == ENTRY_FREE |-> entry_pins[e] == '0)
    else $error("free entry %0d is pinned", e);
  end

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------

  a_ar_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fifo_push |-> ar_fifo_in_ready)
  else $error("AR FIFO overflows");

  a_r_slot_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rb_valid |-> !slot_free[rb_slot])
  else $error("read data for a free slot");

  a_lookup_slot :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> !slot_free[lookup_slot])
  else $error("compare result for a free slot");

  // A finished slot's room is that of its client's credits after this
  // cycle's take
  logic [CLIENT_CODES-1:0][READ_CREDIT_W-1:0] available_for;

  assign available_for[CLIENT_CODES-1:CLIENTS] = '0;
  assign available_for[CLIENTS-1:0] = read_available;

  for (genvar s = 0; s < READ_SLOTS; s++) begin : g_room
    a_read_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_slot_done[s] |-> read_slot_fits[s] ==
        (available_for[read_slot_client[s]] > READ_CREDIT_W'(read_slot_lines[s])))
    else $error("read room of slot %0d disagrees with its client's credits", s);
  end

endmodule

bind hd_mem hd_mem_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .awvalid(hbm.awvalid),
    .awready(hbm.awready),
    .awid(hbm.awid),
    .awaddr(hbm.awaddr),
    .awlen(hbm.awlen),
    .awsize(hbm.awsize),
    .awburst(hbm.awburst),
    .wvalid(hbm.wvalid),
    .wready(hbm.wready),
    .wdata(hbm.wdata),
    .wstrb(hbm.wstrb),
    .wlast(hbm.wlast),
    .bready(hbm.bready),
    .arvalid(hbm.arvalid),
    .arready(hbm.arready),
    .arid(hbm.arid),
    .araddr(hbm.araddr),
    .arlen(hbm.arlen),
    .arsize(hbm.arsize),
    .arburst(hbm.arburst),
    .rready(hbm.rready),
    .req_valid(req_valid),
    .req(req),
    .req_ready(req_ready),
    .rsp_valid(rsp_valid),
    .rsp_ready(rsp_ready),
    .rsp(rsp),
    .entry_state(u_wq.state),
    .entry_pins(u_wq.pins),
    .entry_line(u_wq.line),
    .pin_add(pin_add),
    .pin_release(pin_release),
    .pin_release_entry(pin_release_entry),
    .w1_valid(u_wq.w1_valid),
    .w1_cam_hit(u_wq.w1_cam_hit),
    .w1_same_as_w2(u_wq.w1_same_as_w2),
    .w1_free_found(u_wq.w1_free_found),
    .b0_valid(u_wq.b0_valid),
    .b0_entry(u_wq.b0_entry),
    .w2_valid(u_wq.w2_valid),
    .w2_target_onehot(u_wq.w2_target_onehot),
    .issue_fire(u_wq.issue_fire),
    .issue_line(u_wq.p1_line),
    .issue_request(u_wq.issue_request),
    .issue_pending(u_wq.p1_onehot),
    .read_busy(hbm_busy),
    .read_first(hbm_first),
    .read_lines(hbm_lines),
    .read_miss(hbm_miss),
    .lookup_valid(lookup_valid),
    .lookup_slot(lookup.slot),
    .ar_fifo_push(u_rd.u_ar_fifo.in_valid),
    .ar_fifo_in_ready(u_rd.u_ar_fifo.in_ready),
    .read_push({
      g_port[4].u_port.read_push,
      g_port[3].u_port.read_push,
      g_port[2].u_port.read_push,
      g_port[1].u_port.read_push,
      g_port[0].u_port.read_push
    }),
    .read_fifo_ready({
      g_port[4].u_port.read_in_ready,
      g_port[3].u_port.read_in_ready,
      g_port[2].u_port.read_in_ready,
      g_port[1].u_port.read_in_ready,
      g_port[0].u_port.read_in_ready
    }),
    .write_push({
      g_port[4].u_port.write_push,
      g_port[3].u_port.write_push,
      g_port[2].u_port.write_push,
      g_port[1].u_port.write_push,
      g_port[0].u_port.write_push
    }),
    .write_fifo_ready({
      g_port[4].u_port.write_in_ready,
      g_port[3].u_port.write_in_ready,
      g_port[2].u_port.write_in_ready,
      g_port[1].u_port.write_in_ready,
      g_port[0].u_port.write_in_ready
    }),
    .rb_valid(u_rd.rb_valid),
    .rb_slot(u_rd.rb_slot),
    .slot_free(u_rd.slot_free),
    .ticket_write(ticket_write),
    .ticket_space(ticket_space),
    .read_slot_done(u_rd.slot_done),
    .read_slot_fits(u_rd.slot_fits),
    .read_slot_client(u_rd.slot_client),
    .read_slot_lines(u_rd.slot_lines),
    .read_available(u_rd.available)
);
