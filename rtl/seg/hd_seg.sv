// =============================================================================
// hd_seg.sv: segment store
// =============================================================================

module hd_seg
  import hd_pkg::*;
  import hd_seg_pkg::*;
#(
    parameter int HOLDER_BITS = HOLDER_W,
    parameter int CHUNK_BITS  = CHUNK_W
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    // The region is line aligned
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 [HBM_ADDR_W-1:0] segment_base,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 [    TIME_W-1:0] time_ns,
    // SEGMENT_CHUNKS and SEGMENT_WATERMARK
    input  logic                 [     CHUNK_W:0] segment_chunks,
    input  logic                 [     CHUNK_W:0] evict_watermark,
           hd_seg_hold_if.store                   hold           [ENGINES],
           hd_seg_flow_if.store                   flow           [ENGINES],
           hd_seg_dlv_if.store                    deliver        [ENGINES],
           hd_frame_rd_if.client                  frame_rd,
           hd_seg_pbuf_if.seg                     pbuf_wr,
           hd_page_free_if.src                    page_free,
           hd_mem_if.client                       mem,
           hd_slot_task_if.src                    slot_task,
           hd_ctl_done_if.dst                     ctl_done,
           hd_event_if.src                        events,
    // Slots of holders whose flow's insert was taken, from the binder
    input  logic                                  note_valid,
    output logic                                  note_ready,
    input  logic                 [  HOLDER_W-1:0] note_holder,
    input  logic                 [ FLOW_ID_W-1:0] note_flow_id,
    input  logic                 [    SLOT_W-1:0] note_slot,
    output hd_seg_stat_t                          stats,
    output logic                 [     CHUNK_W:0] chunks_free,
    output logic                                  ready
);

  localparam int QUEUE_DEPTH = 16;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  logic [HBM_LINE_ADDR_W-1:0] segment_line;
  assign segment_line = segment_base[HBM_ADDR_W-1:6];

  // Region size in whole words of 64 chunks, at most the chunks built, and
  // the watermark, both registered
  localparam logic [CHUNK_W:0] CHUNKS_BUILT = (CHUNK_W + 1)'(1 << CHUNK_BITS);
  localparam logic [CHUNK_W:0] WORD_MASK = ~(CHUNK_W + 1)'(WORD_BITS - 1);

  logic [CHUNK_W:0] region_next;
  logic [CHUNK_W:0] region_chunks;
  logic             region_changed;
  logic [CHUNK_W:0] watermark;

  assign region_next = (segment_chunks > CHUNKS_BUILT) ? CHUNKS_BUILT : segment_chunks & WORD_MASK;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      region_chunks  <= CHUNKS_BUILT;
      region_changed <= 1'b0;
      watermark      <= CHUNKS_BUILT >> 4;
    end else begin
      region_chunks  <= region_next;
      region_changed <= region_next != region_chunks;
      watermark      <= evict_watermark;
    end
  end

  // ---------------------------------------------------------------------------
  // Engine ports as vectors
  // ---------------------------------------------------------------------------

  logic             [ENGINES-1:0]             hold_valid;
  logic             [ENGINES-1:0]             hold_ready;
  hd_hold_req_t     [ENGINES-1:0]             hold_req;
  logic             [ENGINES-1:0]             hold_rsp_valid;
  hd_hold_rsp_t                               hold_rsp;
  logic             [ENGINES-1:0]             flow_valid;
  logic             [ENGINES-1:0]             flow_ready;
  hd_seg_flow_req_t [ENGINES-1:0]             flow_req;
  logic             [ENGINES-1:0]             flow_rsp_valid;
  hd_seg_flow_rsp_t                           flow_rsp;
  logic             [ENGINES-1:0]             dlv_valid;
  hd_dlv_t                                    dlv;
  logic             [ENGINES-1:0]             credit;
  logic             [ENGINES-1:0][CELL_W-1:0] credit_cell;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    assign hold_valid[engine] = hold[engine].req_valid;
    assign hold_req[engine] = hold[engine].req;
    assign hold[engine].req_ready = hold_ready[engine];
    assign hold[engine].rsp_valid = hold_rsp_valid[engine];
    assign hold[engine].rsp = hold_rsp;

    assign flow_valid[engine] = flow[engine].req_valid;
    assign flow_req[engine] = flow[engine].req;
    assign flow[engine].req_ready = flow_ready[engine];
    assign flow[engine].rsp_valid = flow_rsp_valid[engine];
    assign flow[engine].rsp = flow_rsp;

    assign deliver[engine].valid = dlv_valid[engine];
    assign deliver[engine].dlv = dlv;
    assign credit[engine] = deliver[engine].credit;
    assign credit_cell[engine] = deliver[engine].credit_cell;
  end

  // ---------------------------------------------------------------------------
  // Chunk allocator and holder buckets
  // ---------------------------------------------------------------------------

  logic               alloc_valid;
  logic [CHUNK_W-1:0] alloc_chunk;
  logic [  CHUNK_W:0] allocator_free;
  logic               first_valid;
  logic [CHUNK_W-1:0] first_chunk;
  logic               first_fill;
  logic [        2:0] first_count;
  logic               hold_take;
  logic               copy_take;
  logic               chunk_free_valid;
  logic               chunk_free_ready;
  logic [CHUNK_W-1:0] chunk_free;
  logic               chunks_ready;
  logic               first_purge;
  logic               purge_pop;
  logic               allocator_free_valid;
  logic               allocator_free_ready;
  logic [CHUNK_W-1:0] allocator_free_chunk;

  // The free count of the whole table is for the allocator's own checks
  /* verilator lint_off PINCONNECTEMPTY */
  hd_seg_chunks #(
      .CHUNK_BITS(CHUNK_BITS)
  ) u_chunks (
      .clk              (clk),
      .rst_n            (rst_n),
      .ready            (chunks_ready),
      .alloc_valid      (alloc_valid),
      .alloc_chunk      (alloc_chunk),
      .alloc_take       (first_fill || copy_take),
      .free_valid       (allocator_free_valid),
      .free_ready       (allocator_free_ready),
      .free_chunk       (allocator_free_chunk),
      .limit            (region_chunks),
      .free_count       (),
      .region_free_count(allocator_free)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // First chunks of held frames wait in a small queue, so the allocator's
  // refill of a few cycles every 64 chunks refuses no hold
  assign first_fill = alloc_valid && chunks_ready && first_count < 3'd4 && !first_purge;

  // Purge of the first-chunk queue
  // A change of the region returns every queued chunk to the allocator, so
  // no chunk taken before a cut is held after it. The queue neither fills
  // nor serves holds meanwhile, and the read-back's frees wait.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_purge <= 1'b0;
    end else begin
      first_purge <= region_changed || (first_purge && first_valid);
    end
  end

  assign purge_pop = first_purge && first_valid && allocator_free_ready;
  assign allocator_free_valid = first_purge ? first_valid : chunk_free_valid;
  assign allocator_free_chunk = first_purge ? first_chunk : chunk_free;
  assign chunk_free_ready = allocator_free_ready && !first_purge;

  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH(CHUNK_W),
      .DEPTH(4)
  ) u_first (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (first_fill),
      .in_ready (),
      .in_data  (alloc_chunk),
      .out_valid(first_valid),
      .out_ready(hold_take || purge_pop),
      .out_data (first_chunk),
      .count    (first_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign chunks_free = allocator_free + (CHUNK_W + 1)'(first_count);

  logic                     move_valid;
  // Read by the checker; the room check keeps the queue from filling
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     move_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  seg_move_t                move;
  logic      [         4:0] move_count;
  logic                     take_request;
  logic      [ EVICT_W-1:0] take_tag;
  logic                     take_valid;
  logic      [ EVICT_W-1:0] take_done_tag;
  logic      [HOLDER_W-1:0] take_holder;
  logic      [  HOLDER_BUCKET_W:0] take_chunks;
  logic                     any_holder;
  logic      [  HOLDER_BUCKET_W:0] largest_chunks;
  logic                     buckets_ready;

  hd_seg_buckets #(
      .HOLDER_BITS(HOLDER_BITS)
  ) u_buckets (
      .clk           (clk),
      .rst_n         (rst_n),
      .ready         (buckets_ready),
      .move_valid    (move_valid),
      .move_ready    (move_ready),
      .move          (move),
      .move_count    (move_count),
      .take_request  (take_request),
      .take_tag      (take_tag),
      .take_valid    (take_valid),
      .take_done_tag (take_done_tag),
      .take_holder   (take_holder),
      .take_chunks   (take_chunks),
      .any_holder    (any_holder),
      .largest_chunks(largest_chunks)
  );

  // ---------------------------------------------------------------------------
  // Holder pipeline
  // ---------------------------------------------------------------------------

  logic                                             internal_valid;
  logic                                             internal_ready;
  seg_op_t                                          internal_op;
  logic         [      EVICTIONS-1:0][HOLDER_W-1:0] victim_holder;
  logic                                             copy_valid;
  seg_copy_t                                        copy_job;
  logic                                             read_valid;
  seg_read_t                                        read_job;
  logic                                             record_write;
  logic         [        CHUNK_W-1:0]               record_chunk;
  seg_frame_t                                       record;
  logic                                             next_write;
  logic         [        CHUNK_W-1:0]               next_chunk;
  logic         [        CHUNK_W-1:0]               next_frame;
  logic                                             event_valid;
  hd_event_t                                        event_rec;
  logic                                             mark_done;
  logic                                             mark_ok;
  logic         [        EVICT_W-1:0]               mark_tag;
  logic                                             mark_slot_valid;
  logic                                             slot_given;
  logic                 [HOLDER_W-1:0]              slot_given_holder;
  logic                 [  SLOT_W-1:0]              slot_given_slot;
  logic         [         SLOT_W-1:0]               mark_slot;
  logic         [      FLOW_ID_W-1:0]               mark_flow_id;
  logic         [HOLDER_CHUNKS_W-1:0]               mark_chunks;
  logic                                             evict_done;
  logic         [        EVICT_W-1:0]               evict_done_tag;
  logic                                             victim_read;
  logic         [       HOLDER_W-1:0]               victim_read_holder;
  logic         [HOLDER_CHUNKS_W-1:0]               victim_read_chunks;
  logic                                             victim_emptied;
  logic                                             holders_full;
  logic         [   COPY_COUNT_W-1:0]               copy_count;
  logic         [  QUEUE_COUNT_W-1:0]               read_count;
  logic         [  QUEUE_COUNT_W-1:0]               event_count;
  hd_seg_stat_t                                     hold_stats;
  logic                                             result_head_valid;
  logic                                             result_pop;
  seg_op_t                                          result_head;
  logic                                             walk_read;
  logic         [        CHUNK_W-1:0]               walk_read_chunk;
  logic                                             walk_read_grant;
  seg_frame_t                                       walk_record;
  logic         [        CHUNK_W-1:0]               walk_next;

  hd_seg_hold #(
      .HOLDER_BITS(HOLDER_BITS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_hold (
      .clk            (clk),
      .rst_n          (rst_n),
      .time_ns        (time_ns),
      .hold_valid     (hold_valid),
      .hold_ready     (hold_ready),
      .hold_req       (hold_req),
      .hold_rsp_valid (hold_rsp_valid),
      .hold_rsp       (hold_rsp),
      .flow_valid     (flow_valid),
      .flow_ready     (flow_ready),
      .flow_req       (flow_req),
      .flow_rsp_valid (flow_rsp_valid),
      .flow_rsp       (flow_rsp),
      .internal_valid (internal_valid),
      .internal_ready (internal_ready),
      .internal_op    (internal_op),
      .victim_holder  (victim_holder),
      .result_valid   (result_head_valid),
      .result_ready   (result_pop),
      .result_op      (result_head),
      .note_valid     (note_valid),
      .note_ready     (note_ready),
      .note_holder    (note_holder),
      .note_flow_id   (note_flow_id),
      .note_slot      (note_slot),
      .alloc_valid    (first_valid && buckets_ready && !first_purge),
      .alloc_chunk    (first_chunk),
      .alloc_take     (hold_take),
      .free_count     (allocator_free),
      .copy_take      (copy_take),
      .copy_count     (copy_count),
      .move_count     (move_count),
      .read_count     (read_count),
      .event_count    (event_count),
      .copy_valid     (copy_valid),
      .copy_job       (copy_job),
      .move_valid     (move_valid),
      .move           (move),
      .read_valid     (read_valid),
      .read_job       (read_job),
      .record_write   (record_write),
      .record_chunk   (record_chunk),
      .record         (record),
      .next_write     (next_write),
      .next_chunk     (next_chunk),
      .next_frame     (next_frame),
      .walk_read      (walk_read),
      .walk_read_chunk(walk_read_chunk),
      .walk_read_grant(walk_read_grant),
      .walk_record    (walk_record),
      .walk_next      (walk_next),
      .event_valid    (event_valid),
      .event_rec      (event_rec),
      .mark_done      (mark_done),
      .mark_ok        (mark_ok),
      .mark_tag       (mark_tag),
      .mark_slot_valid(mark_slot_valid),
      .mark_slot      (mark_slot),
      .mark_flow_id   (mark_flow_id),
      .mark_chunks    (mark_chunks),
      .evict_done     (evict_done),
      .evict_done_tag (evict_done_tag),
      .victim_read    (victim_read),
      .victim_read_holder(victim_read_holder),
      .victim_read_chunks(victim_read_chunks),
      .victim_emptied (victim_emptied),
      .slot_given     (slot_given),
      .slot_given_holder(slot_given_holder),
      .slot_given_slot(slot_given_slot),
      .holders_full   (holders_full),
      .stats          (hold_stats)
  );

  // ---------------------------------------------------------------------------
  // Frame records and links
  // ---------------------------------------------------------------------------

  logic                     record_read;
  logic       [CHUNK_W-1:0] record_read_chunk;
  seg_frame_t               record_read_data;
  logic       [CHUNK_W-1:0] next_read_data;
  logic                     link_write;
  logic       [CHUNK_W-1:0] link_chunk;
  logic       [CHUNK_W-1:0] link_next;
  logic                     link_read;
  logic       [CHUNK_W-1:0] link_read_chunk;
  logic       [CHUNK_W-1:0] link_read_data;
  logic                     readback_record_read;
  logic       [CHUNK_W-1:0] readback_record_chunk;

  // The run walk reads in cycles the read-back walker leaves, which uses
  // a record only in the cycle after its read
  assign record_read       = readback_record_read || walk_read;
  assign record_read_chunk = readback_record_read ? readback_record_chunk : walk_read_chunk;
  assign walk_read_grant   = !readback_record_read;
  assign walk_record       = record_read_data;
  assign walk_next         = next_read_data;

  hd_seg_records #(
      .CHUNK_BITS(CHUNK_BITS)
  ) u_records (
      .clk              (clk),
      .record_write     (record_write),
      .record_chunk     (record_chunk),
      .record           (record),
      .next_write       (next_write),
      .next_chunk       (next_chunk),
      .next_frame       (next_frame),
      .record_read      (record_read),
      .record_read_chunk(record_read_chunk),
      .record_read_data (record_read_data),
      .next_read_data   (next_read_data),
      .link_write       (link_write),
      .link_chunk       (link_chunk),
      .link_next        (link_next),
      .link_read        (link_read),
      .link_read_chunk  (link_read_chunk),
      .link_read_data   (link_read_data)
  );

  // ---------------------------------------------------------------------------
  // Copy
  // ---------------------------------------------------------------------------

  logic                         copy_job_valid;
  logic                         copy_job_ready;
  seg_copy_t                    copy_head;
  logic                         frame_copied;
  logic                         copy_pending;
  logic                         copy_free_valid;
  logic                         copy_free_ready;
  logic        [  HANDLE_W-1:0] copy_free_handle;
  logic                         copy_mem_valid;
  logic                         copy_mem_ready;
  hd_mem_req_t                  copy_mem_req;
  logic                         copy_read_valid;
  logic                         copy_read_ready;
  logic        [    PAGE_W-1:0] copy_read_page;
  logic        [    BEAT_W-1:0] copy_read_beat;
  logic                         copy_rsp_valid;

  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH($bits(seg_copy_t)),
      .DEPTH(COPY_QUEUE)
  ) u_copy_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (copy_valid),
      .in_ready (),
      .in_data  (copy_job),
      .out_valid(copy_job_valid),
      .out_ready(copy_job_ready),
      .out_data (copy_head),
      .count    (copy_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  hd_seg_copy u_copy (
      .clk               (clk),
      .rst_n             (rst_n),
      .segment_line      (segment_line),
      .job_valid         (copy_job_valid),
      .job_ready         (copy_job_ready),
      .job               (copy_head),
      .read_valid        (copy_read_valid),
      .read_ready        (copy_read_ready),
      .read_page         (copy_read_page),
      .read_beat         (copy_read_beat),
      .read_rsp_valid    (copy_rsp_valid),
      .read_rsp_data     (frame_rd.rsp_data),
      .read_rsp_next_page(frame_rd.rsp_next_page),
      .free_valid        (copy_free_valid),
      .free_ready        (copy_free_ready),
      .free_handle       (copy_free_handle),
      .alloc_valid       (alloc_valid && !first_fill),
      .alloc_chunk       (alloc_chunk),
      .alloc_take        (copy_take),
      .link_write        (link_write),
      .link_chunk        (link_chunk),
      .link_next         (link_next),
      .mem_valid         (copy_mem_valid),
      .mem_ready         (copy_mem_ready),
      .mem_req           (copy_mem_req),
      .frame_copied      (frame_copied)
  );

  hd_seg_flight u_flight (
      .clk        (clk),
      .rst_n      (rst_n),
      .issue      (copy_valid),
      .issue_chunk(copy_job.first),
      .done       (frame_copied),
      .query      (readback_record_read),
      .query_chunk(readback_record_chunk),
      .pending    (copy_pending)
  );

  // ---------------------------------------------------------------------------
  // Read-back and comparison
  // ---------------------------------------------------------------------------

  logic                                  read_mem_valid;
  logic                                  read_mem_ready;
  hd_mem_req_t                           read_mem_req;
  logic                                  read_free_valid;
  logic                                  read_free_ready;
  logic        [           HANDLE_W-1:0] read_free_handle;
  logic                                  compare_read_valid;
  logic                                  compare_read_ready;
  logic        [             PAGE_W-1:0] compare_read_page;
  logic        [             BEAT_W-1:0] compare_read_beat;
  logic                                  compare_rsp_valid;
  logic                                  compare_free_valid;
  logic                                  compare_free_ready;
  logic        [           HANDLE_W-1:0] compare_free_handle;
  logic                                  read_error;
  logic                                  pair_dropped;
  logic                                  lost_valid;
  logic                                  lost_ready;
  hd_event_t                             lost_event;
  logic                                  frame_lost;
  // Read by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [$clog2(READBACKS+1)-1:0] busy_slots;
  logic        [              EVICT_W:0] evictions_active;
  /* verilator lint_on UNUSEDSIGNAL */

  hd_seg_readback #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_readback (
      .clk                (clk),
      .rst_n              (rst_n),
      .segment_line       (segment_line),
      .time_ns            (time_ns),
      .job_valid          (read_valid),
      .job                (read_job),
      .job_count          (read_count),
      .record_read        (readback_record_read),
      .record_chunk       (readback_record_chunk),
      .record             (record_read_data),
      .next_frame         (next_read_data),
      .link_read          (link_read),
      .link_chunk         (link_read_chunk),
      .link_next          (link_read_data),
      .copy_pending       (copy_pending),
      .mem_valid          (read_mem_valid),
      .mem_ready          (read_mem_ready),
      .mem_req            (read_mem_req),
      .mem_rsp_valid      (mem.rsp_valid && !mem.rsp.write),
      .mem_rsp            (mem.rsp),
      .reserve_valid      (pbuf_wr.res_valid),
      .reserve_ready      (pbuf_wr.res_ready),
      .reserve_pages      (pbuf_wr.res_pages),
      .write_valid        (pbuf_wr.wr_valid),
      .write_ready        (pbuf_wr.wr_ready),
      .write_data         (pbuf_wr.wr_data),
      .write_first        (pbuf_wr.wr_first),
      .write_last         (pbuf_wr.wr_last),
      .write_bytes        (pbuf_wr.wr_bytes),
      .write_desc         (pbuf_wr.wr_desc),
      .write_handle       (pbuf_wr.wr_handle),
      .page_free_valid    (read_free_valid),
      .page_free_ready    (read_free_ready),
      .page_free_handle   (read_free_handle),
      .chunk_free_valid   (chunk_free_valid),
      .chunk_free_ready   (chunk_free_ready),
      .chunk_free         (chunk_free),
      .credit             (credit),
      .credit_cell        (credit_cell),
      .dlv_valid          (dlv_valid),
      .dlv                (dlv),
      .compare_read_valid (compare_read_valid),
      .compare_read_ready (compare_read_ready),
      .compare_read_page  (compare_read_page),
      .compare_read_beat  (compare_read_beat),
      .compare_rsp_valid  (compare_rsp_valid),
      .frame_rsp_data     (frame_rd.rsp_data),
      .frame_rsp_next_page(frame_rd.rsp_next_page),
      .compare_free_valid (compare_free_valid),
      .compare_free_ready (compare_free_ready),
      .compare_free_handle(compare_free_handle),
      .result_valid       (result_head_valid),
      .result_ready       (result_pop),
      .result_op          (result_head),
      .read_error         (read_error),
      .busy_slots         (busy_slots),
      .pair_dropped       (pair_dropped),
      .lost_valid         (lost_valid),
      .lost_ready         (lost_ready),
      .lost_event         (lost_event),
      .frame_lost         (frame_lost)
  );

  // ---------------------------------------------------------------------------
  // Eviction
  // ---------------------------------------------------------------------------

  hd_seg_evict u_evict (
      .clk            (clk),
      .rst_n          (rst_n),
      .free_count     (chunks_free),
      .watermark      (watermark),
      .holders_full   (holders_full),
      .chunk_freed    (allocator_free_valid && allocator_free_ready),
      .take_request   (take_request),
      .take_tag       (take_tag),
      .take_valid     (take_valid),
      .take_done_tag  (take_done_tag),
      .take_holder    (take_holder),
      .take_chunks    (take_chunks),
      .any_holder     (any_holder),
      .largest_chunks (largest_chunks),
      .op_valid       (internal_valid),
      .op_ready       (internal_ready),
      .op             (internal_op),
      .victim_holder  (victim_holder),
      .mark_done      (mark_done),
      .mark_ok        (mark_ok),
      .mark_tag       (mark_tag),
      .mark_slot_valid(mark_slot_valid),
      .mark_slot      (mark_slot),
      .mark_flow_id   (mark_flow_id),
      .mark_chunks    (mark_chunks),
      .evict_done     (evict_done),
      .evict_done_tag (evict_done_tag),
      .evict_done_chunks(event_valid ? HOLDER_CHUNKS_W'(event_rec.hdr.count) : '0),
      .victim_read    (victim_read),
      .victim_read_holder(victim_read_holder),
      .victim_read_chunks(victim_read_chunks),
      .victim_emptied (victim_emptied),
      .slot_given     (slot_given),
      .slot_given_holder(slot_given_holder),
      .slot_given_slot(slot_given_slot),
      .task_valid     (slot_task.valid),
      .task_ready     (slot_task.ready),
      .task_req       (slot_task.req),
      .done_valid     (ctl_done.valid),
      .done           (ctl_done.done),
      .active         (evictions_active)
  );

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  logic      drain_event_valid;
  logic      drain_event_ready;
  hd_event_t drain_event;

  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo_ram #(
      .WIDTH($bits(hd_event_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (event_valid),
      .in_ready (),
      .in_data  (event_rec),
      .out_valid(drain_event_valid),
      .out_ready(drain_event_ready),
      .out_data (drain_event),
      .count    (event_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Records of lost frames go out when no drain record waits. An offered
  // record stays until it is taken.
  logic events_locked;
  logic locked_lost;
  logic pick_lost;

  assign pick_lost = events_locked ? locked_lost : !drain_event_valid;
  assign events.valid = pick_lost ? lost_valid : drain_event_valid;
  assign events.event_rec = pick_lost ? lost_event : drain_event;
  assign drain_event_ready = events.ready && !pick_lost;
  assign lost_ready = events.ready && pick_lost;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events_locked <= 1'b0;
      locked_lost   <= 1'b0;
    end else begin
      events_locked <= events.valid && !events.ready;
      locked_lost   <= pick_lost;
    end
  end

  // ---------------------------------------------------------------------------
  // Shared ports
  // ---------------------------------------------------------------------------

  hd_seg_ports u_ports (
      .clk                (clk),
      .rst_n              (rst_n),
      .read_mem_valid     (read_mem_valid),
      .read_mem_ready     (read_mem_ready),
      .read_mem_req       (read_mem_req),
      .copy_mem_valid     (copy_mem_valid),
      .copy_mem_ready     (copy_mem_ready),
      .copy_mem_req       (copy_mem_req),
      .mem_valid          (mem.req_valid),
      .mem_ready          (mem.req_ready),
      .mem_req            (mem.req),
      .mem_rsp_ready      (mem.rsp_ready),
      .copy_free_valid    (copy_free_valid),
      .copy_free_ready    (copy_free_ready),
      .copy_free_handle   (copy_free_handle),
      .read_free_valid    (read_free_valid),
      .read_free_ready    (read_free_ready),
      .read_free_handle   (read_free_handle),
      .compare_free_valid (compare_free_valid),
      .compare_free_ready (compare_free_ready),
      .compare_free_handle(compare_free_handle),
      .free_valid         (page_free.valid),
      .free_ready         (page_free.ready),
      .free_handle        (page_free.handle),
      .copy_read_valid    (copy_read_valid),
      .copy_read_ready    (copy_read_ready),
      .copy_read_page     (copy_read_page),
      .copy_read_beat     (copy_read_beat),
      .compare_read_valid (compare_read_valid),
      .compare_read_ready (compare_read_ready),
      .compare_read_page  (compare_read_page),
      .compare_read_beat  (compare_read_beat),
      .frame_valid        (frame_rd.req_valid),
      .frame_ready        (frame_rd.req_ready),
      .frame_page         (frame_rd.req_page),
      .frame_beat         (frame_rd.req_beat),
      .frame_rsp_valid    (frame_rd.rsp_valid),
      .copy_rsp_valid     (copy_rsp_valid),
      .compare_rsp_valid  (compare_rsp_valid)
  );

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------

  // A refused advance and a dropped held frame can meet in one cycle, so
  // conflicts wait in a count and leave one a cycle
  logic [3:0] conflicts_waiting;
  logic       conflict_out;

  assign conflict_out = conflicts_waiting != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      conflicts_waiting <= '0;
    end else begin
      conflicts_waiting <= conflicts_waiting + 4'(hold_stats.conflict) + 4'(pair_dropped) -
          4'(conflict_out);
    end
  end

  always_comb begin
    stats            = hold_stats;
    stats.conflict   = conflict_out;
    stats.copy_error = read_error;
    stats.frame_drop = frame_lost;
  end

  // ---------------------------------------------------------------------------
  // Start-up
  // ---------------------------------------------------------------------------

  // Holds are answered SHARE until the allocator has cleared its table and
  // the holder buckets are out of reset after reset, so the block reports itself busy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready <= 1'b0;
    end else begin
      ready <= chunks_ready && buckets_ready;
    end
  end

endmodule
