// =============================================================================
// hd_ftab_op.sv: routed write-back netlist behind the RTL ports
// =============================================================================

// The write-back operations are laid out with the 64 half-open sets of the
// unit tests, whose set index they pass on. Their netlist, renamed
// hd_ftab_op_routed for these runs, takes the RTL's place through this shell,
// which stops a build with another set index or lock count.
module hd_ftab_op #(
    parameter  int HALF_SET_BITS = 13,
    parameter  int LOCKS         = hd_ftab_pkg::MOVER_LOCKS * hd_ftab_pkg::MOVERS,
    localparam int BBU           = hd_pkg::BUCKET_BITS
) (
    input  logic                                                                 clk,
    input  logic                                                                 rst_n,
    input  logic                          [hd_pkg::HBM_LINE_ADDR_W-1:0]          table_line_base,
    input  logic                                                                 hold,
    output logic                                                                 idle,
    // write-backs
    input  logic                                                                 wb_valid,
    output logic                                                                 wb_ready,
    input  hd_pkg::hd_ftab_wb_t                                                  wb_req,
    output logic                                                                 rsp_valid,
    output hd_pkg::hd_ftab_wb_rsp_t                                              rsp,
    // fingerprints
    output logic                                                                 fp_read_valid,
    input  logic                                                                 fp_read_ready,
    output logic                          [                    BBU-1:0]          fp_read_bucket_a,
    output logic                          [                    BBU-1:0]          fp_read_bucket_b,
    output logic                          [hd_ftab_pkg::OP_FP_ID_W-1:0]          fp_read_id,
    input  logic                                                                 fp_result_valid,
    input  logic                          [hd_ftab_pkg::OP_FP_ID_W-1:0]          fp_result_id,
    input  logic                          [                        7:0]          fp_result_a,
    input  logic                          [                        7:0]          fp_result_b,
    output logic                                                                 fp_write_valid,
    output logic                          [                      BBU:0]          fp_write_slot,
    output logic                          [           hd_pkg::FP_W-1:0]          fp_write_fp,
    // table port
    output logic                                                                 mem_req_valid,
    input  logic                                                                 mem_req_ready,
    output hd_pkg::hd_mem_req_t                                                  mem_req,
    input  logic                                                                 mem_rsp_valid,
    input  hd_pkg::hd_mem_rsp_t                                                  mem_rsp,
    // half-open table
    output logic                                                                 half_valid,
    input  logic                                                                 half_ready,
    output hd_ftab_pkg::ftab_half_op_e                                           half_kind,
    output logic                          [          HALF_SET_BITS-1:0]          half_set,
    output hd_ftab_pkg::ftab_half_entry_t                                        half_entry,
    // relocation locks and residency
    output logic                          [                  LOCKS-1:0]          lock_valid,
    output logic                          [                  LOCKS-1:0][BBU-1:0] lock_bucket,
    output logic                          [                    BBU-1:0]          query_bucket,
    input  logic                                                                 query_busy,
    output logic                          [         hd_pkg::SLOT_W-1:0]          resid_slot,
    input  logic                                                                 resid_busy,
    // result per cell
    output logic                                                                 cell_update,
    // slot notices
    output logic                                                                 note_valid,
    input  logic                                                                 note_ready,
    output hd_pkg::hd_slot_note_t                                                note,
    input  logic                          [  hd_pkg::TIMER_STAMP_W-1:0]          note_stamp,
    // table full
    output logic                                                                 event_valid,
    input  logic                                                                 event_ready,
    output hd_pkg::hd_event_t                                                    event_rec,
    // statistics
    output logic                                                                 stat_insert,
    output logic                                                                 stat_remove,
    output logic                                                                 stat_table_full,
    output logic                                                                 stat_refused
);
  import hd_pkg::*;
  import hd_ftab_pkg::*;

  localparam int ROUTED_HALF_SET_BITS = 6;
  localparam int ROUTED_LOCKS = 96;

  if (HALF_SET_BITS != ROUTED_HALF_SET_BITS) begin : g_half_set_bits
    $fatal(
        1,
        "hd_ftab_op was routed with HALF_SET_BITS = %0d, not %0d",
        ROUTED_HALF_SET_BITS,
        HALF_SET_BITS
    );
  end

  if (LOCKS != ROUTED_LOCKS) begin : g_locks
    $fatal(1, "hd_ftab_op was routed with LOCKS = %0d, not %0d", ROUTED_LOCKS, LOCKS);
  end

  logic [$bits(half_kind)-1:0] routed_half_kind;

  assign half_kind = ftab_half_op_e'(routed_half_kind);

  hd_ftab_op_routed u_routed (
      .clk             (clk),
      .rst_n           (rst_n),
      .table_line_base (table_line_base),
      .hold            (hold),
      .idle            (idle),
      .wb_valid        (wb_valid),
      .wb_ready        (wb_ready),
      .wb_req          (wb_req),
      .rsp_valid       (rsp_valid),
      .rsp             (rsp),
      .fp_read_valid   (fp_read_valid),
      .fp_read_ready   (fp_read_ready),
      .fp_read_bucket_a(fp_read_bucket_a),
      .fp_read_bucket_b(fp_read_bucket_b),
      .fp_read_id      (fp_read_id),
      .fp_result_valid (fp_result_valid),
      .fp_result_id    (fp_result_id),
      .fp_result_a     (fp_result_a),
      .fp_result_b     (fp_result_b),
      .fp_write_valid  (fp_write_valid),
      .fp_write_slot   (fp_write_slot),
      .fp_write_fp     (fp_write_fp),
      .mem_req_valid   (mem_req_valid),
      .mem_req_ready   (mem_req_ready),
      .mem_req         (mem_req),
      .mem_rsp_valid   (mem_rsp_valid),
      .mem_rsp         (mem_rsp),
      .half_valid      (half_valid),
      .half_ready      (half_ready),
      .half_kind       (routed_half_kind),
      .half_set        (half_set),
      .half_entry      (half_entry),
      .lock_valid      (lock_valid),
      .lock_bucket     (lock_bucket),
      .query_bucket    (query_bucket),
      .query_busy      (query_busy),
      .resid_slot      (resid_slot),
      .resid_busy      (resid_busy),
      .cell_update     (cell_update),
      .note_valid      (note_valid),
      .note_ready      (note_ready),
      .note            (note),
      .note_stamp      (note_stamp),
      .event_valid     (event_valid),
      .event_ready     (event_ready),
      .event_rec       (event_rec),
      .stat_insert     (stat_insert),
      .stat_remove     (stat_remove),
      .stat_table_full (stat_table_full),
      .stat_refused    (stat_refused)
  );

endmodule
