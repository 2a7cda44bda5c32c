// =============================================================================
// hd_ftab_slow.sv: routed mover netlist behind the RTL ports
// =============================================================================

// A mover is laid out with the 64 half-open sets of the unit tests, whose
// set index it passes on. Its netlist, renamed hd_ftab_slow_routed for these
// runs, serves all sixteen movers through this shell, which stops a build
// with another set index.
module hd_ftab_slow #(
    parameter  int HALF_SET_BITS = 13,
    localparam int LOCKS         = hd_ftab_pkg::MOVER_LOCKS,
    localparam int ALL_LOCKS     = hd_ftab_pkg::MOVER_LOCKS * hd_ftab_pkg::MOVERS,
    localparam int BBU           = hd_pkg::BUCKET_BITS
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                  [   hd_ftab_pkg::MOVER_W-1:0]          mover,
    input  logic                  [hd_pkg::HBM_LINE_ADDR_W-1:0]          table_line_base,
    output logic                                                         idle,
    // inserts
    input  logic                                                         start,
    input  hd_pkg::hd_ftab_wb_t                                          start_op,
    output logic                                                         done,
    input  logic                                                         done_take,
    output hd_pkg::hd_ftab_wb_t                                          done_op,
    output logic                                                         done_slot_valid,
    output logic                                                         done_full,
    output logic                  [         hd_pkg::SLOT_W-1:0]          done_slot,
    // fingerprints
    output logic                                                         fp_read_valid,
    input  logic                                                         fp_read_ready,
    output logic                  [                    BBU-1:0]          fp_read_bucket_a,
    output logic                  [                    BBU-1:0]          fp_read_bucket_b,
    input  logic                                                         fp_result_valid,
    input  logic                  [                        7:0]          fp_result_a,
    input  logic                  [                        7:0]          fp_result_b,
    output logic                                                         fp_write_valid,
    output logic                  [                      BBU:0]          fp_write_slot,
    output logic                  [           hd_pkg::FP_W-1:0]          fp_write_fp,
    // table port
    output logic                                                         mem_req_valid,
    input  logic                                                         mem_req_ready,
    output hd_pkg::hd_mem_req_t                                          mem_req,
    input  logic                                                         mem_rsp_valid,
    // Responses arrive routed by their tag, which is not read again here
    /* verilator lint_off UNUSEDSIGNAL */
    input  hd_pkg::hd_mem_rsp_t                                          mem_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    // half-open table
    output logic                                                         half_valid,
    input  logic                                                         half_ready,
    output logic                  [          HALF_SET_BITS-1:0]          half_set,
    output hd_pkg::hd_key_t                                              half_key,
    // locks: this mover's, every mover's, the claim turn and the pipeline's
    // use of this mover's buckets
    output logic                  [                  LOCKS-1:0]          lock_valid,
    output logic                  [                  LOCKS-1:0][BBU-1:0] lock_bucket,
    input  logic                  [              ALL_LOCKS-1:0]          all_lock_valid,
    input  logic                  [              ALL_LOCKS-1:0][BBU-1:0] all_lock_bucket,
    output logic                                                         claiming,
    input  logic                                                         claim_grant,
    input  logic                  [    hd_ftab_pkg::MOVERS-1:0]          older,
    output logic                  [                    BBU-1:0]          work_bucket_a,
    output logic                  [                    BBU-1:0]          work_bucket_b,
    input  logic                                                         buckets_busy,
    // victim records, in the store that the movers share
    output logic                                                         record_write,
    output logic                  [                        2:0]          record_write_address,
    output logic                                                         record_read_request,
    output logic                  [                        2:0]          record_read_address,
    input  logic                                                         record_read_grant,
    input  logic                  [         hd_pkg::LINE_W-1:0]          record_read_data,
    // lookups in flight and residency, shared by the movers in turn
    output logic                                                         query_want,
    input  logic                                                         query_grant,
    output logic                  [                    BBU-1:0]          query_bucket,
    input  logic                                                         query_busy,
    output logic                  [         hd_pkg::SLOT_W-1:0]          resid_slot,
    input  logic                                                         resid_busy,
    // slot notices
    output logic                                                         note_valid,
    output hd_pkg::hd_slot_note_t                                        note,
    input  logic                                                         port_busy,
    // table full
    output logic                                                         event_valid,
    input  logic                                                         event_ready,
    output hd_pkg::hd_event_t                                            event_rec,
    // statistics
    output logic                                                         stat_table_full
);
  import hd_pkg::*;
  import hd_ftab_pkg::*;

  localparam int ROUTED_HALF_SET_BITS = 6;

  if (HALF_SET_BITS != ROUTED_HALF_SET_BITS) begin : g_half_set_bits
    $fatal(
        1,
        "hd_ftab_slow was routed with HALF_SET_BITS = %0d, not %0d",
        ROUTED_HALF_SET_BITS,
        HALF_SET_BITS
    );
  end

  hd_ftab_slow_routed u_routed (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mover               (mover),
      .table_line_base     (table_line_base),
      .idle                (idle),
      .start               (start),
      .start_op            (start_op),
      .done                (done),
      .done_take           (done_take),
      .done_op             (done_op),
      .done_slot_valid     (done_slot_valid),
      .done_full           (done_full),
      .done_slot           (done_slot),
      .fp_read_valid       (fp_read_valid),
      .fp_read_ready       (fp_read_ready),
      .fp_read_bucket_a    (fp_read_bucket_a),
      .fp_read_bucket_b    (fp_read_bucket_b),
      .fp_result_valid     (fp_result_valid),
      .fp_result_a         (fp_result_a),
      .fp_result_b         (fp_result_b),
      .fp_write_valid      (fp_write_valid),
      .fp_write_slot       (fp_write_slot),
      .fp_write_fp         (fp_write_fp),
      .mem_req_valid       (mem_req_valid),
      .mem_req_ready       (mem_req_ready),
      .mem_req             (mem_req),
      .mem_rsp_valid       (mem_rsp_valid),
      .mem_rsp             (mem_rsp),
      .half_valid          (half_valid),
      .half_ready          (half_ready),
      .half_set            (half_set),
      .half_key            (half_key),
      .lock_valid          (lock_valid),
      .lock_bucket         (lock_bucket),
      .all_lock_valid      (all_lock_valid),
      .all_lock_bucket     (all_lock_bucket),
      .claiming            (claiming),
      .claim_grant         (claim_grant),
      .older               (older),
      .work_bucket_a       (work_bucket_a),
      .work_bucket_b       (work_bucket_b),
      .buckets_busy        (buckets_busy),
      .record_write        (record_write),
      .record_write_address(record_write_address),
      .record_read_request (record_read_request),
      .record_read_address (record_read_address),
      .record_read_grant   (record_read_grant),
      .record_read_data    (record_read_data),
      .query_want          (query_want),
      .query_grant         (query_grant),
      .query_bucket        (query_bucket),
      .query_busy          (query_busy),
      .resid_slot          (resid_slot),
      .resid_busy          (resid_busy),
      .note_valid          (note_valid),
      .note                (note),
      .port_busy           (port_busy),
      .event_valid         (event_valid),
      .event_ready         (event_ready),
      .event_rec           (event_rec),
      .stat_table_full     (stat_table_full)
  );

endmodule
