// =============================================================================
// hd_seg_chk.sv: handshake, chunk ownership and queue assertions for hd_seg
// =============================================================================

// Chunk ownership is tracked beside the design: a chunk is owned from the
// cycle it is taken until it is freed, and neither may happen twice.
module hd_seg_chk
  import hd_pkg::*;
  import hd_seg_pkg::*;
#(
    parameter int CHUNK_BITS  = CHUNK_W,
    parameter int QUEUE_DEPTH = 16
) (
    input logic                                         clk,
    input logic                                         rst_n,
    // Engine ports
    input logic             [              ENGINES-1:0] hold_valid,
    input logic             [              ENGINES-1:0] hold_ready,
    input hd_hold_req_t     [              ENGINES-1:0] hold_req,
    input logic             [              ENGINES-1:0] flow_valid,
    input logic             [              ENGINES-1:0] flow_ready,
    input hd_seg_flow_req_t [              ENGINES-1:0] flow_req,
    input logic             [              ENGINES-1:0] hold_rsp_valid,
    input logic             [              ENGINES-1:0] flow_rsp_valid,
    input logic             [              ENGINES-1:0] dlv_valid,
    // Other ports
    input logic                                         mem_valid,
    input logic                                         mem_ready,
    input hd_mem_req_t                                  mem_req,
    input logic                                         free_valid,
    input logic                                         free_ready,
    input logic             [             HANDLE_W-1:0] free_handle,
    input logic                                         task_valid,
    input logic                                         task_ready,
    input hd_slot_task_t                                task_req,
    input logic                                         note_valid,
    input logic                                         note_ready,
    input logic             [             HOLDER_W-1:0] note_holder,
    input logic             [            FLOW_ID_W-1:0] note_flow_id,
    input logic             [               SLOT_W-1:0] note_slot,
    input logic                                         reserve_valid,
    input logic                                         reserve_ready,
    input logic             [                 PAGE_W:0] reserve_pages,
    input logic                                         write_valid,
    input logic                                         write_ready,
    input logic             [               DATA_W-1:0] write_data,
    input logic                                         read_valid,
    input logic                                         read_ready,
    input logic             [               PAGE_W-1:0] read_page,
    input logic                                         event_valid,
    input logic                                         event_ready,
    // Chunks
    input logic                                         alloc_valid,
    input logic                                         alloc_take,
    input logic             [              CHUNK_W-1:0] alloc_chunk,
    input logic                                         chunk_free_valid,
    input logic                                         chunk_free_ready,
    input logic             [              CHUNK_W-1:0] chunk_free,
    input logic             [                CHUNK_W:0] chunks_free,
    input logic                                         chunks_ready,
    input logic             [                CHUNK_W:0] region_chunks,
    input logic                                         first_take,
    input logic             [              CHUNK_W-1:0] first_chunk,
    // Queues
    input logic                                         move_valid,
    input logic                                         move_ready,
    input logic                                         copy_valid,
    input logic             [         COPY_COUNT_W-1:0] copy_count,
    input logic                                         job_valid,
    input logic             [$clog2(QUEUE_DEPTH+1)-1:0] read_count,
    input logic                                         event_push,
    input logic             [$clog2(QUEUE_DEPTH+1)-1:0] event_count,
    input logic                                         holder_free,
    input logic                                         holder_release,
    input logic                                         hold_take,
    input logic                                         copy_take,
    input logic             [  $clog2(READBACKS+1)-1:0] busy_slots,
    input logic             [                EVICT_W:0] evictions_active,
    input logic             [            EVICTIONS-1:0] victim_reads
);

  localparam int CHUNK_COUNT = 1 << CHUNK_BITS;

  // The allocator takes a new region size within two cycles
  logic [CHUNK_W:0] region_before;
  logic [CHUNK_W:0] region_older;
  logic             region_steady;

  always_ff @(posedge clk) begin
    region_before <= region_chunks;
    region_older  <= region_before;
  end

  assign region_steady = region_chunks == region_before && region_chunks == region_older;

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    hd_hs_chk #(
        .WIDTH($bits(hd_hold_req_t))
    ) u_hold (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(hold_valid[engine]),
        .ready(hold_ready[engine]),
        .data (hold_req[engine])
    );

    hd_hs_chk #(
        .WIDTH($bits(hd_seg_flow_req_t))
    ) u_flow (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(flow_valid[engine]),
        .ready(flow_ready[engine]),
        .data (flow_req[engine])
    );
  end

  hd_hs_chk #(
      .WIDTH($bits(hd_mem_req_t))
  ) u_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(mem_valid),
      .ready(mem_ready),
      .data (mem_req)
  );

  hd_hs_chk #(
      .WIDTH(HANDLE_W)
  ) u_free (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(free_valid),
      .ready(free_ready),
      .data (free_handle)
  );

  hd_hs_chk #(
      .WIDTH($bits(hd_slot_task_t))
  ) u_task (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(task_valid),
      .ready(task_ready),
      .data (task_req)
  );

  hd_hs_chk #(
      .WIDTH(HOLDER_W + FLOW_ID_W + SLOT_W)
  ) u_note (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(note_valid),
      .ready(note_ready),
      .data ({note_holder, note_flow_id, note_slot})
  );

  hd_hs_chk #(
      .WIDTH(PAGE_W + 1)
  ) u_reserve (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(reserve_valid),
      .ready(reserve_ready),
      .data (reserve_pages)
  );

  hd_hs_chk #(
      .WIDTH(DATA_W)
  ) u_write (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(write_valid),
      .ready(write_ready),
      .data (write_data)
  );

  hd_hs_chk #(
      .WIDTH(PAGE_W)
  ) u_read (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(read_valid),
      .ready(read_ready),
      .data (read_page)
  );

  a_event_known :
  assert property (@(posedge clk) disable iff (!rst_n) event_valid && !event_ready |=> event_valid)
  else $error("event dropped before ready");

  a_one_hold_response :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hold_rsp_valid))
  else $error("two hold responses in one cycle");

  a_one_flow_response :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(flow_rsp_valid))
  else $error("two flow responses in one cycle");

  a_one_delivery :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(dlv_valid))
  else $error("two deliveries in one cycle");

  // ---------------------------------------------------------------------------
  // Chunk ownership
  // ---------------------------------------------------------------------------

  logic [CHUNK_COUNT-1:0] owned;
  logic [      CHUNK_W:0] owned_count;
  logic                   take;
  logic                   give;

  assign take = alloc_valid && alloc_take;
  assign give = chunk_free_valid && chunk_free_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int chunk = 0; chunk < CHUNK_COUNT; chunk++) begin
        owned[chunk] <= 1'b0;
      end
      owned_count <= '0;
    end else begin
      if (take) begin
        owned[alloc_chunk[CHUNK_BITS-1:0]] <= 1'b1;
      end
      if (give) begin
        owned[chunk_free[CHUNK_BITS-1:0]] <= 1'b0;
      end
      owned_count <= owned_count + (CHUNK_W + 1)'(take) - (CHUNK_W + 1)'(give);
    end
  end

  a_take_free_chunk :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !owned[alloc_chunk[CHUNK_BITS-1:0]])
  else $error("chunk %0d allocated twice", alloc_chunk);

  a_free_owned_chunk :
  assert property (@(posedge clk) disable iff (!rst_n) give |-> owned[chunk_free[CHUNK_BITS-1:0]] ||
      (take && alloc_chunk == chunk_free))
  else $error("chunk %0d freed while free", chunk_free);

  a_chunk_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) take && region_steady |->
      32'(alloc_chunk) < 32'(region_chunks))
  else $error("chunk %0d past the region", alloc_chunk);

  a_first_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) first_take && region_steady |->
      32'(first_chunk) < 32'(region_chunks))
  else $error("queued chunk %0d past the region taken by a hold", first_chunk);

  // Chunks held past a smaller region count as taken until they are freed,
  // so the free count is zero while the owned chunks outnumber the region
  logic [31:0] region_free_expected;

  assign region_free_expected = (32'(owned_count) >= 32'(region_chunks)) ? '0 :
      32'(region_chunks) - 32'(owned_count);

  a_chunk_count :
  assert property (@(posedge clk) disable iff (!rst_n) chunks_ready && region_steady |->
      32'(chunks_free) == region_free_expected)
  else $error("free count %0d and %0d owned chunks disagree", chunks_free, owned_count);

  a_one_taker :
  assert property (@(posedge clk) disable iff (!rst_n) !(hold_take && copy_take))
  else $error("two chunk takers in one cycle");

  // ---------------------------------------------------------------------------
  // Queues and limits
  // ---------------------------------------------------------------------------

  a_move_room :
  assert property (@(posedge clk) disable iff (!rst_n) move_valid |-> move_ready)
  else $error("class move queue overflow");

  a_copy_room :
  assert property (@(posedge clk) disable iff (!rst_n) copy_valid |-> 32'(copy_count) < COPY_QUEUE)
  else $error("copy queue overflow");

  a_read_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> 32'(read_count) < QUEUE_DEPTH)
  else $error("read-back queue overflow");

  a_event_room :
  assert property (@(posedge clk) disable iff (!rst_n) event_push |-> 32'(event_count) < QUEUE_DEPTH)
  else $error("event queue overflow");

  a_holder_queue :
  assert property (@(posedge clk) disable iff (!rst_n) holder_release |-> holder_free)
  else $error("holder released into a full queue, so released twice");

  a_readbacks :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(busy_slots) <= READBACKS)
  else $error("more than %0d read-backs", READBACKS);

  a_evictions :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(evictions_active) <= EVICTIONS)
  else $error("more than %0d evictions", EVICTIONS);

  // A marked holder read back by its flow is the victim of one tag
  a_victim_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(victim_reads))
  else $error("a holder read back as the victim of two tags");

endmodule

bind hd_seg hd_seg_chk #(
    .CHUNK_BITS (CHUNK_BITS),
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .hold_valid      (hold_valid),
    .hold_ready      (hold_ready),
    .hold_req        (hold_req),
    .flow_valid      (flow_valid),
    .flow_ready      (flow_ready),
    .flow_req        (flow_req),
    .hold_rsp_valid  (hold_rsp_valid),
    .flow_rsp_valid  (flow_rsp_valid),
    .dlv_valid       (dlv_valid),
    .mem_valid       (mem.req_valid),
    .mem_ready       (mem.req_ready),
    .mem_req         (mem.req),
    .free_valid      (page_free.valid),
    .free_ready      (page_free.ready),
    .free_handle     (page_free.handle),
    .task_valid      (slot_task.valid),
    .task_ready      (slot_task.ready),
    .task_req        (slot_task.req),
    .note_valid      (note_valid),
    .note_ready      (note_ready),
    .note_holder     (note_holder),
    .note_flow_id    (note_flow_id),
    .note_slot       (note_slot),
    .reserve_valid   (pbuf_wr.res_valid),
    .reserve_ready   (pbuf_wr.res_ready),
    .reserve_pages   (pbuf_wr.res_pages),
    .write_valid     (pbuf_wr.wr_valid),
    .write_ready     (pbuf_wr.wr_ready),
    .write_data      (pbuf_wr.wr_data),
    .read_valid      (frame_rd.req_valid),
    .read_ready      (frame_rd.req_ready),
    .read_page       (frame_rd.req_page),
    .event_valid     (events.valid),
    .event_ready     (events.ready),
    .alloc_valid     (alloc_valid),
    .alloc_take      (first_fill || copy_take),
    .alloc_chunk     (alloc_chunk),
    .chunk_free_valid(allocator_free_valid),
    .chunk_free_ready(allocator_free_ready),
    .chunk_free      (allocator_free_chunk),
    .chunks_free     (allocator_free),
    .chunks_ready    (chunks_ready),
    .region_chunks   (region_chunks),
    .first_take      (hold_take),
    .first_chunk     (first_chunk),
    .move_valid      (move_valid),
    .move_ready      (move_ready),
    .copy_valid      (copy_valid),
    .copy_count      (copy_count),
    .job_valid       (read_valid),
    .read_count      (read_count),
    .event_push      (event_valid),
    .event_count     (event_count),
    .holder_free     (u_hold.u_commit.holder_free),
    .holder_release  (u_hold.u_commit.release_holder),
    .hold_take       (first_fill),
    .copy_take       (copy_take),
    .busy_slots      (busy_slots),
    .evictions_active(evictions_active),
    .victim_reads    (u_evict.read_match)
);
