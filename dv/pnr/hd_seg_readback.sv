// =============================================================================
// hd_seg_readback.sv: routed read-back behind the RTL ports
// =============================================================================

// The read-back is laid out at the queue depth of the block. Its netlist,
// renamed hd_seg_readback_routed for these runs, takes the RTL's place through
// this shell, which stops a build at any other depth.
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

  localparam int ROUTED_QUEUE_DEPTH = 16;

  if (QUEUE_DEPTH != ROUTED_QUEUE_DEPTH) begin : g_size
    $fatal(1, "hd_seg_readback was routed with QUEUE_DEPTH %0d", ROUTED_QUEUE_DEPTH);
  end

  hd_seg_readback_routed u_routed (
      .clk                (clk),
      .rst_n              (rst_n),
      .segment_line       (segment_line),
      .time_ns            (time_ns),
      .job_valid          (job_valid),
      .job                (job),
      .job_count          (job_count),
      .record_read        (record_read),
      .record_chunk       (record_chunk),
      .record             (record),
      .next_frame         (next_frame),
      .link_read          (link_read),
      .link_chunk         (link_chunk),
      .link_next          (link_next),
      .copy_pending       (copy_pending),
      .mem_valid          (mem_valid),
      .mem_ready          (mem_ready),
      .mem_req            (mem_req),
      .mem_rsp_valid      (mem_rsp_valid),
      .mem_rsp            (mem_rsp),
      .reserve_valid      (reserve_valid),
      .reserve_ready      (reserve_ready),
      .reserve_pages      (reserve_pages),
      .write_valid        (write_valid),
      .write_ready        (write_ready),
      .write_data         (write_data),
      .write_first        (write_first),
      .write_last         (write_last),
      .write_bytes        (write_bytes),
      .write_desc         (write_desc),
      .write_handle       (write_handle),
      .page_free_valid    (page_free_valid),
      .page_free_ready    (page_free_ready),
      .page_free_handle   (page_free_handle),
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
      .frame_rsp_data     (frame_rsp_data),
      .frame_rsp_next_page(frame_rsp_next_page),
      .compare_free_valid (compare_free_valid),
      .compare_free_ready (compare_free_ready),
      .compare_free_handle(compare_free_handle),
      .result_valid       (result_valid),
      .result_ready       (result_ready),
      .result_op          (result_op),
      .read_error         (read_error),
      .busy_slots         (busy_slots),
      .pair_dropped       (pair_dropped),
      .lost_valid         (lost_valid),
      .lost_ready         (lost_ready),
      .lost_event         (lost_event),
      .frame_lost         (frame_lost)
  );

endmodule
