// =============================================================================
// hd_seg_hold.sv: routed holder pipeline behind the RTL ports
// =============================================================================

// The holder pipeline is laid out with the 256 holders of the seg tests. Its
// netlist, renamed hd_seg_hold_routed for these runs, takes the RTL's place
// through this shell, which stops a build at any other size.
module hd_seg_hold
  import hd_pkg::*;
  import hd_seg_pkg::*;
#(
    parameter  int HOLDER_BITS   = HOLDER_W,
    parameter  int QUEUE_DEPTH   = 16,
    localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic             [         TIME_W-1:0]               time_ns,
    // Engine requests
    input  logic             [        ENGINES-1:0]               hold_valid,
    output logic             [        ENGINES-1:0]               hold_ready,
    input  hd_hold_req_t     [        ENGINES-1:0]               hold_req,
    output logic             [        ENGINES-1:0]               hold_rsp_valid,
    output hd_hold_rsp_t                                         hold_rsp,
    input  logic             [        ENGINES-1:0]               flow_valid,
    output logic             [        ENGINES-1:0]               flow_ready,
    input  hd_seg_flow_req_t [        ENGINES-1:0]               flow_req,
    output logic             [        ENGINES-1:0]               flow_rsp_valid,
    output hd_seg_flow_rsp_t                                     flow_rsp,
    // Internal ops from the eviction control
    input  logic                                                 internal_valid,
    output logic                                                 internal_ready,
    input  seg_op_t                                              internal_op,
    input  logic             [      EVICTIONS-1:0][HOLDER_W-1:0] victim_holder,
    // Outcomes of comparisons, resumed as ops
    input  logic                                                 result_valid,
    output logic                                                 result_ready,
    input  seg_op_t                                              result_op,
    // Slots of holders from the binder
    input  logic                                                 note_valid,
    output logic                                                 note_ready,
    input  logic             [       HOLDER_W-1:0]               note_holder,
    input  logic             [      FLOW_ID_W-1:0]               note_flow_id,
    input  logic             [         SLOT_W-1:0]               note_slot,
    // First chunk of a held frame
    input  logic                                                 alloc_valid,
    input  logic             [        CHUNK_W-1:0]               alloc_chunk,
    output logic                                                 alloc_take,
    input  logic             [          CHUNK_W:0]               free_count,
    input  logic                                                 copy_take,
    // Fill of the queues downstream
    input  logic             [   COPY_COUNT_W-1:0]               copy_count,
    input  logic             [                4:0]               move_count,
    input  logic             [  QUEUE_COUNT_W-1:0]               read_count,
    input  logic             [  QUEUE_COUNT_W-1:0]               event_count,
    // Outputs
    output logic                                                 copy_valid,
    output seg_copy_t                                            copy_job,
    output logic                                                 move_valid,
    output seg_move_t                                            move,
    output logic                                                 read_valid,
    output seg_read_t                                            read_job,
    output logic                                                 record_write,
    output logic             [        CHUNK_W-1:0]               record_chunk,
    output seg_frame_t                                           record,
    output logic                                                 next_write,
    output logic             [        CHUNK_W-1:0]               next_chunk,
    output logic             [        CHUNK_W-1:0]               next_frame,
    // Frame record reads of the run walk, in cycles the read-back leaves
    output logic                                                 walk_read,
    output logic             [        CHUNK_W-1:0]               walk_read_chunk,
    input  logic                                                 walk_read_grant,
    input  seg_frame_t                                           walk_record,
    input  logic             [        CHUNK_W-1:0]               walk_next,
    output logic                                                 event_valid,
    output hd_event_t                                            event_rec,
    output logic                                                 mark_done,
    output logic                                                 mark_ok,
    output logic             [        EVICT_W-1:0]               mark_tag,
    output logic                                                 mark_slot_valid,
    output logic             [         SLOT_W-1:0]               mark_slot,
    output logic             [      FLOW_ID_W-1:0]               mark_flow_id,
    output logic             [HOLDER_CHUNKS_W-1:0]               mark_chunks,
    output logic                                                 evict_done,
    output logic             [        EVICT_W-1:0]               evict_done_tag,
    output logic                                                 victim_read,
    output logic             [       HOLDER_W-1:0]               victim_read_holder,
    output logic             [HOLDER_CHUNKS_W-1:0]               victim_read_chunks,
    output logic                                                 victim_emptied,
    output logic                                                 slot_given,
    output logic             [       HOLDER_W-1:0]               slot_given_holder,
    output logic             [         SLOT_W-1:0]               slot_given_slot,
    output logic                                                 holders_full,
    output hd_seg_stat_t                                         stats
);

  localparam int ROUTED_HOLDER_BITS = 8;
  localparam int ROUTED_QUEUE_DEPTH = 16;

  if (HOLDER_BITS != ROUTED_HOLDER_BITS || QUEUE_DEPTH != ROUTED_QUEUE_DEPTH) begin : g_size
    $fatal(
        1,
        "hd_seg_hold was routed with HOLDER_BITS %0d, QUEUE_DEPTH %0d",
        ROUTED_HOLDER_BITS,
        ROUTED_QUEUE_DEPTH
    );
  end

  hd_seg_hold_routed u_routed (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_ns           (time_ns),
      .hold_valid        (hold_valid),
      .hold_ready        (hold_ready),
      .hold_req          (hold_req),
      .hold_rsp_valid    (hold_rsp_valid),
      .hold_rsp          (hold_rsp),
      .flow_valid        (flow_valid),
      .flow_ready        (flow_ready),
      .flow_req          (flow_req),
      .flow_rsp_valid    (flow_rsp_valid),
      .flow_rsp          (flow_rsp),
      .internal_valid    (internal_valid),
      .internal_ready    (internal_ready),
      .internal_op       (internal_op),
      .victim_holder     (victim_holder),
      .result_valid      (result_valid),
      .result_ready      (result_ready),
      .result_op         (result_op),
      .note_valid        (note_valid),
      .note_ready        (note_ready),
      .note_holder       (note_holder),
      .note_flow_id      (note_flow_id),
      .note_slot         (note_slot),
      .alloc_valid       (alloc_valid),
      .alloc_chunk       (alloc_chunk),
      .alloc_take        (alloc_take),
      .free_count        (free_count),
      .copy_take         (copy_take),
      .copy_count        (copy_count),
      .move_count        (move_count),
      .read_count        (read_count),
      .event_count       (event_count),
      .copy_valid        (copy_valid),
      .copy_job          (copy_job),
      .move_valid        (move_valid),
      .move              (move),
      .read_valid        (read_valid),
      .read_job          (read_job),
      .record_write      (record_write),
      .record_chunk      (record_chunk),
      .record            (record),
      .next_write        (next_write),
      .next_chunk        (next_chunk),
      .next_frame        (next_frame),
      .walk_read         (walk_read),
      .walk_read_chunk   (walk_read_chunk),
      .walk_read_grant   (walk_read_grant),
      .walk_record       (walk_record),
      .walk_next         (walk_next),
      .event_valid       (event_valid),
      .event_rec         (event_rec),
      .mark_done         (mark_done),
      .mark_ok           (mark_ok),
      .mark_tag          (mark_tag),
      .mark_slot_valid   (mark_slot_valid),
      .mark_slot         (mark_slot),
      .mark_flow_id      (mark_flow_id),
      .mark_chunks       (mark_chunks),
      .evict_done        (evict_done),
      .evict_done_tag    (evict_done_tag),
      .victim_read       (victim_read),
      .victim_read_holder(victim_read_holder),
      .victim_read_chunks(victim_read_chunks),
      .victim_emptied    (victim_emptied),
      .slot_given        (slot_given),
      .slot_given_holder (slot_given_holder),
      .slot_given_slot   (slot_given_slot),
      .holders_full      (holders_full),
      .stats             (stats)
  );

endmodule
