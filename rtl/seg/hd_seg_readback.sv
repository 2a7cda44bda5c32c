// =============================================================================
// hd_seg_readback.sv: read-back, frame rebuild and held frame comparison
// =============================================================================

module hd_seg_readback
  import hd_pkg::*;
  import hd_seg_pkg::*;
#(
    parameter int QUEUE_DEPTH = 16
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic        [      HBM_LINE_ADDR_W-1:0]             segment_line,
    input  logic        [               TIME_W-1:0]             time_ns,
    // Jobs from the holder pipeline
    input  logic                                                job_valid,
    input  seg_read_t                                           job,
    output logic        [$clog2(QUEUE_DEPTH+1)-1:0]             job_count,
    // Frame records and links
    output logic                                                record_read,
    output logic        [              CHUNK_W-1:0]             record_chunk,
    input  seg_frame_t                                          record,
    input  logic        [              CHUNK_W-1:0]             next_frame,
    output logic                                                link_read,
    output logic        [              CHUNK_W-1:0]             link_chunk,
    input  logic        [              CHUNK_W-1:0]             link_next,
    input  logic                                                copy_pending,
    // HBM reads
    output logic                                                mem_valid,
    input  logic                                                mem_ready,
    output hd_mem_req_t                                         mem_req,
    input  logic                                                mem_rsp_valid,
    input  hd_mem_rsp_t                                         mem_rsp,
    // Packet buffer
    output logic                                                reserve_valid,
    input  logic                                                reserve_ready,
    output logic        [                 PAGE_W:0]             reserve_pages,
    output logic                                                write_valid,
    input  logic                                                write_ready,
    output logic        [               DATA_W-1:0]             write_data,
    output logic                                                write_first,
    output logic                                                write_last,
    output logic        [                      6:0]             write_bytes,
    output hd_desc_t                                            write_desc,
    input  logic        [             HANDLE_W-1:0]             write_handle,
    output logic                                                page_free_valid,
    input  logic                                                page_free_ready,
    output logic        [             HANDLE_W-1:0]             page_free_handle,
    // Chunks back to the allocator
    output logic                                                chunk_free_valid,
    input  logic                                                chunk_free_ready,
    output logic        [              CHUNK_W-1:0]             chunk_free,
    // Deliveries
    input  logic        [              ENGINES-1:0]             credit,
    input  logic        [              ENGINES-1:0][CELL_W-1:0] credit_cell,
    output logic        [              ENGINES-1:0]             dlv_valid,
    output hd_dlv_t                                             dlv,
    // Frame store reads of the comparison
    output logic                                                compare_read_valid,
    input  logic                                                compare_read_ready,
    output logic        [               PAGE_W-1:0]             compare_read_page,
    output logic        [               BEAT_W-1:0]             compare_read_beat,
    input  logic                                                compare_rsp_valid,
    input  logic        [               DATA_W-1:0]             frame_rsp_data,
    input  logic        [               PAGE_W-1:0]             frame_rsp_next_page,
    output logic                                                compare_free_valid,
    input  logic                                                compare_free_ready,
    output logic        [             HANDLE_W-1:0]             compare_free_handle,
    // Outcomes to the holder pipeline
    output logic                                                result_valid,
    input  logic                                                result_ready,
    output seg_op_t                                             result_op,
    output logic                                                read_error,
    output logic        [  $clog2(READBACKS+1)-1:0]             busy_slots,
    output logic                                                pair_dropped,
    // Records of frames lost to HBM errors
    output logic                                                lost_valid,
    input  logic                                                lost_ready,
    output hd_event_t                                           lost_event,
    output logic                                                frame_lost
);

  // ---------------------------------------------------------------------------
  // Job queue
  // ---------------------------------------------------------------------------

  logic      read_job_valid;
  logic      read_job_ready;
  seg_read_t read_head;

  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo_ram #(
      .WIDTH($bits(seg_read_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_read_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_valid),
      .in_ready (),
      .in_data  (job),
      .out_valid(read_job_valid),
      .out_ready(read_job_ready),
      .out_data (read_head),
      .count    (job_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Read-back and write-out
  // ---------------------------------------------------------------------------

  logic                             ring_room;
  logic           [READ_RING_W-1:0] ring_tail;
  logic                             issue;
  seg_ring_meta_t                   issue_meta;
  logic                             frame_queued;
  seg_queued_t                      queue_entry;
  logic                             writer_deliver;
  logic                             writer_skip;
  logic           [READ_SLOT_W-1:0] writer_slot;
  logic           [  READBACKS-1:0][FLOW_ID_W-1:0] slot_flow_id;
  logic           [  READBACKS-1:0]                slot_flow_slot_valid;
  logic           [  READBACKS-1:0][   SLOT_W-1:0] slot_flow_slot;
  logic                             deliver_busy;
  logic                             fix_valid;
  logic           [READ_SLOT_W-1:0] fix_slot;
  logic                             fix_dir;
  logic           [      SEQ_W-1:0] fix_point;
  logic                             compared_written;
  logic                             compared_skip;
  logic           [READ_SLOT_W-1:0] compared_slot_written;
  logic                             pair_valid;
  logic                             pair_room;
  seg_pair_t                        pair_entry;
  logic                             ring_free_valid;
  logic           [    CHUNK_W-1:0] ring_free_chunk;
  logic                             ring_free_pop;
  logic                             walker_wants;
  logic           [   ENGINE_W-1:0] walker_engine;
  hd_dlv_t                          walker_dlv;
  logic                             compared;
  logic           [READ_SLOT_W-1:0] compared_slot;
  logic                             compared_differs;
  logic                             compare_valid;
  logic                             compare_ready;
  seg_cmp_t                         compare_job;
  logic                             outcome_valid;
  logic                             outcome_ready;
  seg_op_t                          outcome_op;

  hd_seg_read u_read (
      .clk                  (clk),
      .rst_n                (rst_n),
      .segment_line         (segment_line),
      .job_valid            (read_job_valid),
      .job_ready            (read_job_ready),
      .job                  (read_head),
      .record_read          (record_read),
      .record_chunk         (record_chunk),
      .record               (record),
      .next_frame           (next_frame),
      .link_read            (link_read),
      .link_chunk           (link_chunk),
      .link_next            (link_next),
      .copy_pending         (copy_pending),
      .reserve_valid        (reserve_valid),
      .reserve_ready        (reserve_ready),
      .reserve_pages        (reserve_pages),
      .mem_valid            (mem_valid),
      .mem_ready            (mem_ready),
      .mem_req              (mem_req),
      .ring_room            (ring_room),
      .ring_tail            (ring_tail),
      .issue                (issue),
      .issue_meta           (issue_meta),
      .frame_queued         (frame_queued),
      .queue_entry          (queue_entry),
      .writer_deliver       (writer_deliver),
      .writer_skip          (writer_skip),
      .writer_slot          (writer_slot),
      .deliver_busy         (deliver_busy),
      .compared_written     (compared_written),
      .compared_skip        (compared_skip),
      .compared_slot_written(compared_slot_written),
      .fix_valid            (fix_valid),
      .fix_slot             (fix_slot),
      .fix_dir              (fix_dir),
      .fix_point            (fix_point),
      .ring_free_valid      (ring_free_valid),
      .ring_free_chunk      (ring_free_chunk),
      .ring_free_pop        (ring_free_pop),
      .free_valid           (chunk_free_valid),
      .free_ready           (chunk_free_ready),
      .free_chunk           (chunk_free),
      .walker_wants         (walker_wants),
      .walker_engine        (walker_engine),
      .walker_dlv           (walker_dlv),
      .credit               (credit),
      .credit_cell          (credit_cell),
      .compared             (compared),
      .compared_slot        (compared_slot),
      .compared_differs     (compared_differs),
      .result_valid         (outcome_valid),
      .result_ready         (outcome_ready),
      .result_op            (outcome_op),
      .busy_slots           (busy_slots),
      .slot_flow_id         (slot_flow_id),
      .slot_flow_slot_valid (slot_flow_slot_valid),
      .slot_flow_slot       (slot_flow_slot)
  );

  hd_seg_write u_write (
      .clk             (clk),
      .rst_n           (rst_n),
      .time_ns         (time_ns),
      .ring_room       (ring_room),
      .ring_tail       (ring_tail),
      .issue           (issue),
      .issue_meta      (issue_meta),
      .frame_queued    (frame_queued),
      .queue_entry     (queue_entry),
      .rsp_valid       (mem_rsp_valid),
      .rsp             (mem_rsp),
      .ring_free_valid (ring_free_valid),
      .ring_free_chunk (ring_free_chunk),
      .ring_free_pop   (ring_free_pop),
      .write_valid     (write_valid),
      .write_ready     (write_ready),
      .write_data      (write_data),
      .write_first     (write_first),
      .write_last      (write_last),
      .write_bytes     (write_bytes),
      .write_desc      (write_desc),
      .write_handle    (write_handle),
      .page_free_valid (page_free_valid),
      .page_free_ready (page_free_ready),
      .page_free_handle(page_free_handle),
      .pair_valid      (pair_valid),
      .pair_room       (pair_room),
      .pair_entry      (pair_entry),
      .compared_written(compared_written),
      .compared_skip   (compared_skip),
      .compared_slot   (compared_slot_written),
      .compare_valid   (compare_valid),
      .compare_ready   (compare_ready),
      .compare_job     (compare_job),
      .read_error      (read_error)
  );

  // ---------------------------------------------------------------------------
  // Held frame pairs and deliveries
  // ---------------------------------------------------------------------------

  logic     pair_compare_valid;
  logic     pair_compare_ready;
  seg_cmp_t pair_compare_job;
  logic     pair_compared;
  logic                   lost_room;
  logic [READ_SLOT_W-1:0] lost_slot;
  logic                   lost_dir;
  logic [      SEQ_W-1:0] lost_seq;
  logic [      SEQ_W-1:0] lost_end;
  logic [      SEQ_W-1:0] lost_lane;

  hd_seg_pair u_pair (
      .clk            (clk),
      .rst_n          (rst_n),
      .entry_valid    (pair_valid),
      .entry_room     (pair_room),
      .entry          (pair_entry),
      .compare_valid  (pair_compare_valid),
      .compare_ready  (pair_compare_ready),
      .compare_job    (pair_compare_job),
      .compare_done   (pair_compared),
      .compare_differs(compared_differs),
      .walker_wants   (walker_wants),
      .walker_engine  (walker_engine),
      .walker_dlv     (walker_dlv),
      .deliver_busy   (deliver_busy),
      .dlv_valid      (dlv_valid),
      .dlv            (dlv),
      .delivered      (writer_deliver),
      .delivered_skip (writer_skip),
      .delivered_slot (writer_slot),
      .fix_valid      (fix_valid),
      .fix_slot       (fix_slot),
      .fix_dir        (fix_dir),
      .fix_point      (fix_point),
      .dropped        (pair_dropped),
      .lost_room      (lost_room),
      .lost           (frame_lost),
      .lost_slot      (lost_slot),
      .lost_dir       (lost_dir),
      .lost_seq       (lost_seq),
      .lost_end       (lost_end),
      .lost_lane      (lost_lane)
  );

  // ---------------------------------------------------------------------------
  // Records of lost frames
  // ---------------------------------------------------------------------------

  // A frame lost to a failed chunk write or read-back leaves its range
  // unscanned, and that range is announced in an eviction record of its own.
  // The pair waits while the queue has no room, so nothing is dropped. The
  // range is registered as the pair gives it and cut at the lane's point a
  // cycle later, which leaves room for one frame in flight.
  localparam int LOST_DEPTH = 4;

  logic                   staged_valid;
  logic [READ_SLOT_W-1:0] staged_slot;
  logic                   staged_dir;
  logic [      SEQ_W-1:0] staged_seq;
  logic [      SEQ_W-1:0] staged_end;
  logic [      SEQ_W-1:0] staged_lane;
  logic [      SEQ_W-1:0] lost_start;
  logic [      SEQ_W-1:0] lost_length;
  logic                   lost_gap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_valid <= 1'b0;
    end else begin
      staged_valid <= frame_lost;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_lost) begin
      staged_slot <= lost_slot;
      staged_dir  <= lost_dir;
      staged_seq  <= lost_seq;
      staged_end  <= lost_end;
      staged_lane <= lost_lane;
    end
  end

  assign lost_start = $signed(staged_seq - staged_lane) > 0 ? staged_seq : staged_lane;
  assign lost_length = staged_end - lost_start;
  assign lost_gap = staged_valid && $signed(lost_length) > 0;

  typedef struct packed {
    logic [FLOW_ID_W-1:0] flow_id;
    logic                 slot_valid;
    logic [SLOT_W-1:0]    slot;
    logic                 dir;
    logic [SEQ_W-1:0]     start;
    logic [23:0]          length;
  } lost_t;

  lost_t                               lost_in;
  lost_t                               lost_head;
  logic  [$clog2(LOST_DEPTH+1)-1:0]    lost_count;
  hd_evict_body_t                      lost_body;

  // Slot fields padded to a power of two, so every slot number reads a
  // defined entry
  localparam int SLOT_ENTRIES = 1 << READ_SLOT_W;

  logic [SLOT_ENTRIES-1:0][FLOW_ID_W-1:0] entry_flow_id;
  logic [SLOT_ENTRIES-1:0]                entry_slot_valid;
  logic [SLOT_ENTRIES-1:0][   SLOT_W-1:0] entry_slot;

  always_comb begin
    entry_flow_id                   = '0;
    entry_slot_valid                = '0;
    entry_slot                      = '0;
    entry_flow_id[READBACKS-1:0]    = slot_flow_id;
    entry_slot_valid[READBACKS-1:0] = slot_flow_slot_valid;
    entry_slot[READBACKS-1:0]       = slot_flow_slot;
  end

  assign lost_in = '{
          flow_id: entry_flow_id[staged_slot],
          slot_valid: entry_slot_valid[staged_slot],
          slot: entry_slot[staged_slot],
          dir: staged_dir,
          start: lost_start,
          length: (lost_length > SEQ_W'(24'hFFFFFF)) ? 24'hFFFFFF : lost_length[23:0]
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_room <= 1'b0;
    end else begin
      lost_room <= 32'(lost_count) <= LOST_DEPTH - 3;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH($bits(lost_t)),
      .DEPTH(LOST_DEPTH)
  ) u_lost (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lost_gap),
      .in_ready (),
      .in_data  (lost_in),
      .out_valid(lost_valid),
      .out_ready(lost_ready),
      .out_data (lost_head),
      .count    (lost_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    lost_body = '0;
    lost_body.ranges[0].valid = 1'b1;
    lost_body.ranges[0].dir = lost_head.dir;
    lost_body.ranges[0].length = lost_head.length;
    lost_body.ranges[0].start_seq = lost_head.start;
  end

  assign lost_event = '{
          hdr: '{
              time_ns: time_ns,
              flow_id: lost_head.flow_id,
              slot: lost_head.slot_valid ? 32'(lost_head.slot) : '1,
              count: '0,
              flags: '0,
              reason: EVICT_REASON_LOST,
              kind: EVENT_EVICTION
          },
          body: lost_body
      };

  // ---------------------------------------------------------------------------
  // Comparison
  // ---------------------------------------------------------------------------

  logic     cmp_job_valid;
  logic     cmp_job_ready;
  seg_cmp_t cmp_job;
  logic     cmp_done;
  logic     cmp_done_keep;

  // A pair waits at most for one frame's comparison, and a compare slot's
  // outcome never waits on a pair, so the pair goes first
  assign cmp_job_valid = pair_compare_valid || compare_valid;
  assign cmp_job = pair_compare_valid ? pair_compare_job : compare_job;
  assign pair_compare_ready = cmp_job_ready;
  assign compare_ready = cmp_job_ready && !pair_compare_valid;

  hd_seg_cmp u_cmp (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (cmp_job_valid),
      .job_ready    (cmp_job_ready),
      .job          (cmp_job),
      .read_valid   (compare_read_valid),
      .read_ready   (compare_read_ready),
      .read_page    (compare_read_page),
      .read_beat    (compare_read_beat),
      .rsp_valid    (compare_rsp_valid),
      .rsp_data     (frame_rsp_data),
      .rsp_next_page(frame_rsp_next_page),
      .free_valid   (compare_free_valid),
      .free_ready   (compare_free_ready),
      .free_handle  (compare_free_handle),
      .done         (cmp_done),
      .done_keep    (cmp_done_keep),
      .done_slot    (compared_slot),
      .done_differs (compared_differs)
  );

  assign compared = cmp_done && !cmp_done_keep;
  assign pair_compared = cmp_done && cmp_done_keep;

  // ---------------------------------------------------------------------------
  // Outcomes
  // ---------------------------------------------------------------------------

  // Outcomes wait here for the holder pipeline, which lets no more compares
  // wait than the queue holds
  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo_ram #(
      .WIDTH($bits(seg_op_t)),
      .DEPTH(COMPARE_QUEUE)
  ) u_results (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (outcome_valid),
      .in_ready (outcome_ready),
      .in_data  (outcome_op),
      .out_valid(result_valid),
      .out_ready(result_ready),
      .out_data (result_op),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
