// =============================================================================
// hd_host_chk.sv: bus, ring and loader assertions for hd_host
// =============================================================================

module hd_host_chk
  import hd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register slave
    input logic                  bvalid,
    input logic                  bready,
    input logic [           1:0] bresp,
    input logic                  rvalid,
    input logic                  rready,
    input logic [CSR_DATA_W-1:0] rdata,

    // Host master
    input logic                     awvalid,
    input logic                     awready,
    input logic [  HOST_ADDR_W-1:0] awaddr,
    input logic [              7:0] awlen,
    input logic                     wvalid,
    input logic                     wready,
    input logic [  HOST_DATA_W-1:0] wdata,
    input logic [HOST_DATA_W/8-1:0] wstrb,
    input logic                     wlast,
    input logic                     arvalid,
    input logic                     arready,
    input logic [  HOST_ADDR_W-1:0] araddr,
    input logic [              7:0] arlen,

    // Internals
    input logic                    load_fill,
    input logic                    load_busy,
    input logic                    admission_stopped,
    input logic                    load_buffer_ready,
    input logic      [ENGINES-1:0] hit_in_valid,
    input logic                    hit_grant_valid,
    input logic                    hit_active,
    input logic      [ENGINES-1:0] hit_owner,
    input logic                    ring_hit_fire,
    input logic                    ring_hit_last,
    input logic                    ring_block_end,
    input logic                    ring_event_valid,
    input logic                    ring_event_ready,
    input hd_event_t               ring_event,
    input logic                    ring_event_write,
    input logic                    event_stage_valid,
    input logic                    event_queue_ready
);

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  hd_hs_chk #(
      .WIDTH(2)
  ) u_b_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(bvalid),
      .ready(bready),
      .data (bresp)
  );

  hd_hs_chk #(
      .WIDTH(CSR_DATA_W)
  ) u_r_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rvalid),
      .ready(rready),
      .data (rdata)
  );

  hd_hs_chk #(
      .WIDTH(HOST_ADDR_W + 8)
  ) u_aw_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(awvalid),
      .ready(awready),
      .data ({awaddr, awlen})
  );

  hd_hs_chk #(
      .WIDTH(HOST_DATA_W + HOST_DATA_W / 8 + 1)
  ) u_w_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(wvalid),
      .ready(wready),
      .data ({wdata, wstrb, wlast})
  );

  hd_hs_chk #(
      .WIDTH(HOST_ADDR_W + 8)
  ) u_ar_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(arvalid),
      .ready(arready),
      .data ({araddr, arlen})
  );

  hd_hs_chk #(
      .WIDTH(EVENT_W)
  ) u_event_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(ring_event_valid),
      .ready(ring_event_ready),
      .data (ring_event)
  );

  // ---------------------------------------------------------------------------
  // Bursts
  // ---------------------------------------------------------------------------

  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awlen < 8'd16 && awaddr[3:0] == '0 || awlen == 8'd0)
  else $error("write burst longer than 16 beats or not on a beat");

  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> 13'(awaddr[11:4]) + 13'(awlen) < 13'd256)
  else $error("write burst crosses a 4 KB boundary");

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> arlen < 8'd16 && 13'(araddr[11:4]) + 13'(arlen) < 13'd256)
  else $error("read burst crosses a 4 KB boundary or is too long");

  // ---------------------------------------------------------------------------
  // Internals
  // ---------------------------------------------------------------------------

  a_load_room :
  assert property (@(posedge clk) disable iff (!rst_n) load_fill |-> load_buffer_ready)
  else $error("loader beat buffer overflow");

  a_load_stops_admission :
  assert property (@(posedge clk) disable iff (!rst_n) load_busy |-> admission_stopped)
  else $error("admission open while the loader runs");

  a_hit_grant :
  assert property (@(posedge clk) disable iff (!rst_n) hit_in_valid != '0 |-> hit_grant_valid)
  else $error("hit arbiter idle with a requester");

  a_hit_owner :
  assert property (@(posedge clk) disable iff (!rst_n) hit_active |-> $onehot(hit_owner))
  else $error("hit block without exactly one owner");

  a_event_stage_room :
  assert property (@(posedge clk) disable iff (!rst_n) event_stage_valid |-> event_queue_ready)
  else $error("staged event record finds its queue full");

  a_event_write_head :
  assert property (@(posedge clk) disable iff (!rst_n) ring_event_write |-> ring_event_valid)
  else $error("event record written without a record at the queue head");

  a_hit_block_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_hit_fire |-> ring_hit_last == ring_block_end)
  else $error("hit block length differs from its header");

endmodule

bind hd_host hd_host_chk u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .bvalid           (csr.bvalid),
    .bready           (csr.bready),
    .bresp            (csr.bresp),
    .rvalid           (csr.rvalid),
    .rready           (csr.rready),
    .rdata            (csr.rdata),
    .awvalid          (host.awvalid),
    .awready          (host.awready),
    .awaddr           (write_address),
    .awlen            (host.awlen),
    .wvalid           (host.wvalid),
    .wready           (host.wready),
    .wdata            (write_data),
    .wstrb            (write_strobe),
    .wlast            (host.wlast),
    .arvalid          (host.arvalid),
    .arready          (host.arready),
    .araddr           (read_address),
    .arlen            (host.arlen),
    .load_fill        (u_load.r_fire),
    .load_buffer_ready(u_load.buffer_ready),
    .load_busy        (load_busy),
    .admission_stopped(cfg.pause),
    .hit_in_valid     (u_hit.request),
    .hit_grant_valid  (u_hit.grant_valid),
    .hit_active       (u_hit.active),
    .hit_owner        (u_hit.owner),
    .ring_hit_fire    (merged_hit_valid && merged_hit_ready),
    .ring_hit_last    (u_ring.hit_last),
    .ring_block_end   (u_ring.w_index == u_ring.write_beats - 1'b1),
    .ring_event_valid (ring_event_valid),
    .ring_event_ready (ring_event_ready),
    .ring_event       (ring_event),
    .ring_event_write (u_ring.event_write),
    .event_stage_valid(u_evt.stage_valid),
    .event_queue_ready(u_evt.queue_ready)
);
