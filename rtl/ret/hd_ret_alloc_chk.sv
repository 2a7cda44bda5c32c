// =============================================================================
// hd_ret_alloc_chk.sv: allocator checkout and count assertions
// =============================================================================

module hd_ret_alloc_chk #(
    parameter int WORDS        = 4,
    parameter int WORD_INDEX_W = 2,
    parameter int INDEX_BITS   = 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [       WORDS-1:0] summary,
    input logic                    candidate_valid,
    input logic [WORD_INDEX_W-1:0] candidate,
    input logic                    ready,
    input logic                    checkout_issue,
    input logic                    cache_valid,
    input logic                    cache_found,
    input logic [    INDEX_BITS:0] free_count,
    input logic [    INDEX_BITS:0] sweep_limit
);

  a_candidate_live :
  assert property (@(posedge clk) disable iff (!rst_n) candidate_valid |-> summary[candidate])
  else $error("candidate word %0d has no free index", candidate);

  a_one_word_out :
  assert property (@(posedge clk) disable iff (!rst_n) checkout_issue |-> !(cache_valid && cache_found))
  else $error("checkout while a word is out");

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> free_count < sweep_limit)
  else $error("free count %0d at limit %0d", free_count, sweep_limit);

endmodule

bind hd_ret_alloc hd_ret_alloc_chk #(
    .WORDS       (WORDS),
    .WORD_INDEX_W(WORD_INDEX_W),
    .INDEX_BITS  (INDEX_BITS)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .summary        (summary),
    .candidate_valid(candidate_valid),
    .candidate      (candidate),
    .ready          (ready),
    .checkout_issue (checkout_issue),
    .cache_valid    (cache_valid),
    .cache_found    (cache_found),
    .free_count     (free_count),
    .sweep_limit    (sweep_limit)
);
