// =============================================================================
// hd_ftab_look.sv: routed lookup netlist behind the RTL ports
// =============================================================================

// The lookup front end is laid out with the 96 locks of the unit's movers.
// Its netlist, renamed hd_ftab_look_routed for these runs, takes the RTL's
// place through this shell, which stops a build with other locks.
module hd_ftab_look #(
    parameter  int LOCKS  = 6,
    localparam int BBU    = hd_pkg::BUCKET_BITS,
    localparam int META_W = hd_ftab_pkg::LOOKUP_W + hd_pkg::FP_W + 2 * BBU + hd_pkg::SLOT_W + 3
) (
    input  logic                                                                  clk,
    input  logic                                                                  rst_n,
    input  logic                          [ hd_pkg::HBM_LINE_ADDR_W-1:0]          table_line_base,
    input  logic                                                                  hold,
    output logic                                                                  idle,
    // context requests
    input  logic                                                                  req_valid,
    output logic                                                                  req_ready,
    input  hd_pkg::hd_ctx_req_t                                                   req,
    // buckets held by a relocation
    input  logic                          [                   LOCKS-1:0]          lock_valid,
    input  logic                          [                   LOCKS-1:0][BBU-1:0] lock_bucket,
    // in-flight bucket query
    input  logic                          [                     BBU-1:0]          query_bucket,
    output logic                                                                  query_busy,
    // fingerprints
    output logic                                                                  fp_read_valid,
    input  logic                                                                  fp_read_ready,
    output logic                          [                     BBU-1:0]          fp_read_bucket_a,
    output logic                          [                     BBU-1:0]          fp_read_bucket_b,
    output logic                          [                  META_W-1:0]          fp_read_id,
    input  logic                                                                  fp_result_valid,
    input  logic                          [                         7:0]          fp_result_a,
    input  logic                          [                         7:0]          fp_result_b,
    input  logic                          [                  META_W-1:0]          fp_result_id,
    // half-open table
    output logic                                                                  half_valid,
    input  logic                                                                  half_ready,
    input  logic                                                                  half_result_valid,
    input  logic                                                                  half_result_hit,
    input  hd_ftab_pkg::ftab_half_entry_t                                         half_result_entry,
    // to the delivery side
    output logic                                                                  info_write,
    output logic                          [   hd_ftab_pkg::LOOKUP_W-1:0]          info_lookup,
    output hd_pkg::hd_ctx_req_t                                                   info_req,
    output logic                                                                  join_write,
    output logic                          [   hd_ftab_pkg::LOOKUP_W-1:0]          join_lookup,
    output logic                                                                  join_half_hit,
    output hd_ftab_pkg::ftab_half_entry_t                                         join_half_entry,
    output hd_ftab_pkg::ftab_token_e                                              join_token,
    output logic                                                                  join_token_valid,
    output logic                          [                         2:0]          join_reads,
    input  logic                          [    hd_ftab_pkg::LOOKUPS-1:0]          free_mask,
    // context tags
    output logic                                                                  issue_valid,
    output logic                          [           hd_pkg::TAG_W-1:0]          issue_tag,
    output logic                          [   hd_ftab_pkg::LOOKUP_W-1:0]          issue_lookup,
    output logic                          [hd_ftab_pkg::CANDIDATE_W-1:0]          issue_candidate,
    output hd_ftab_pkg::ftab_read_e                                               issue_kind,
    input  logic                                                                  tag_return,
    input  logic                          [           hd_pkg::TAG_W-1:0]          tag_return_tag,
    input  logic                                                                  second_valid,
    input  logic                          [   hd_ftab_pkg::LOOKUP_W-1:0]          second_lookup,
    input  logic                                                                  second_state,
    input  logic                          [hd_ftab_pkg::CANDIDATE_W-1:0]          second_candidate,
    // context reads
    output logic                                                                  mem_req_valid,
    input  logic                                                                  mem_req_ready,
    output hd_pkg::hd_mem_req_t                                                   mem_req
);
  import hd_pkg::*;
  import hd_ftab_pkg::*;

  localparam int ROUTED_LOCKS = 96;

  if (LOCKS != ROUTED_LOCKS) begin : g_locks
    $fatal(1, "hd_ftab_look was routed with LOCKS = %0d, not %0d", ROUTED_LOCKS, LOCKS);
  end

  logic [$bits(join_token)-1:0] routed_join_token;
  logic [$bits(issue_kind)-1:0] routed_issue_kind;

  assign join_token = ftab_token_e'(routed_join_token);
  assign issue_kind = ftab_read_e'(routed_issue_kind);

  hd_ftab_look_routed u_routed (
      .clk              (clk),
      .rst_n            (rst_n),
      .table_line_base  (table_line_base),
      .hold             (hold),
      .idle             (idle),
      .req_valid        (req_valid),
      .req_ready        (req_ready),
      .req              (req),
      .lock_valid       (lock_valid),
      .lock_bucket      (lock_bucket),
      .query_bucket     (query_bucket),
      .query_busy       (query_busy),
      .fp_read_valid    (fp_read_valid),
      .fp_read_ready    (fp_read_ready),
      .fp_read_bucket_a (fp_read_bucket_a),
      .fp_read_bucket_b (fp_read_bucket_b),
      .fp_read_id       (fp_read_id),
      .fp_result_valid  (fp_result_valid),
      .fp_result_a      (fp_result_a),
      .fp_result_b      (fp_result_b),
      .fp_result_id     (fp_result_id),
      .half_valid       (half_valid),
      .half_ready       (half_ready),
      .half_result_valid(half_result_valid),
      .half_result_hit  (half_result_hit),
      .half_result_entry(half_result_entry),
      .info_write       (info_write),
      .info_lookup      (info_lookup),
      .info_req         (info_req),
      .join_write       (join_write),
      .join_lookup      (join_lookup),
      .join_half_hit    (join_half_hit),
      .join_half_entry  (join_half_entry),
      .join_token       (routed_join_token),
      .join_token_valid (join_token_valid),
      .join_reads       (join_reads),
      .free_mask        (free_mask),
      .issue_valid      (issue_valid),
      .issue_tag        (issue_tag),
      .issue_lookup     (issue_lookup),
      .issue_candidate  (issue_candidate),
      .issue_kind       (routed_issue_kind),
      .tag_return       (tag_return),
      .tag_return_tag   (tag_return_tag),
      .second_valid     (second_valid),
      .second_lookup    (second_lookup),
      .second_state     (second_state),
      .second_candidate (second_candidate),
      .mem_req_valid    (mem_req_valid),
      .mem_req_ready    (mem_req_ready),
      .mem_req          (mem_req)
  );

endmodule
