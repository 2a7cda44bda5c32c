// =============================================================================
// hd_ret_alloc_chk.sv: allocator checkout and count assertions
// =============================================================================

// The free flag of every word is kept here as the summary RAM holds it once
// each checkout's clear has landed, so an offered word can be checked
module hd_ret_alloc_chk #(
    parameter int WORDS        = 4,
    parameter int WORD_BITS    = 64,
    parameter int WORD_INDEX_W = 2,
    parameter int INDEX_BITS   = 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    sweep_active,
    input logic [WORD_INDEX_W-1:0] sweep_word,
    input logic [   WORD_BITS-1:0] sweep_data,
    input logic                    op_valid,
    input logic [WORD_INDEX_W-1:0] op_word,
    input logic [   WORD_BITS-1:0] new_data,
    input logic                    candidate_valid,
    input logic [WORD_INDEX_W-1:0] candidate,
    input logic                    ready,
    input logic                    checkout_issue,
    input logic                    cache_valid,
    input logic                    cache_found,
    input logic [    INDEX_BITS:0] free_count,
    input logic [    INDEX_BITS:0] sweep_limit
);

  logic [WORDS-1:0] word_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int word = 0; word < WORDS; word++) begin
        word_free[word] <= 1'b0;
      end
    end else if (sweep_active) begin
      word_free[sweep_word] <= sweep_data != '0;
    end else begin
      if (op_valid) begin
        word_free[op_word] <= new_data != '0;
      end
      if (checkout_issue) begin
        word_free[candidate] <= 1'b0;
      end
    end
  end

  a_candidate_live :
  assert property (@(posedge clk) disable iff (!rst_n) candidate_valid |-> word_free[candidate])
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
    .WORD_BITS   (WORD_BITS),
    .WORD_INDEX_W(WORD_INDEX_W),
    .INDEX_BITS  (INDEX_BITS)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .sweep_active   (sweep_active),
    .sweep_word     (sweep_word),
    .sweep_data     (sweep_data),
    .op_valid       (op_valid),
    .op_word        (op_word),
    .new_data       (new_data),
    .candidate_valid(candidate_valid),
    .candidate      (candidate),
    .ready          (ready),
    .checkout_issue (checkout_issue),
    .cache_valid    (cache_valid),
    .cache_found    (cache_found),
    .free_count     (free_count),
    .sweep_limit    (sweep_limit)
);
