// =============================================================================
// hd_seg_buckets_chk.sv: victim and list assertions for hd_seg_buckets
// =============================================================================

// A shadow of the lists is kept from the moves as the buckets apply them and
// from the victims taken. Every move must find its holder where the shadow
// has it, and every victim must be the most recently listed holder of the
// highest non-empty count.
module hd_seg_buckets_chk
  import hd_pkg::*;
  import hd_seg_pkg::*;
#(
    parameter int HOLDER_BITS = HOLDER_W,
    parameter int MOVE_DEPTH  = 16
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              head_pop,
    input seg_move_t                         head,
    input logic                              take_start,
    input logic                              take_valid,
    input logic      [       HOLDER_W-1:0]   take_holder,
    input logic      [         HOLDER_BUCKET_W:0]   take_chunks,
    input logic      [$clog2(MOVE_DEPTH+1)-1:0] ahead,
    input logic      [$clog2(MOVE_DEPTH+1)-1:0] queue_count
);

  localparam int HOLDER_COUNT = 1 << HOLDER_BITS;

  int     listed_bucket[HOLDER_COUNT];
  bit     taken        [HOLDER_COUNT];
  longint listed_order [HOLDER_COUNT];
  int     bucket_size  [HOLDER_BUCKETS];
  longint order;

  // The shadow is updated in place, so a move and a victim of one cycle
  // see each other's changes in the order the buckets apply them
  /* verilator lint_off BLKSEQ */
  function automatic void unlist(logic [HOLDER_BITS-1:0] holder);
    bucket_size[listed_bucket[holder]]--;
    listed_bucket[holder] = -1;
  endfunction

  function automatic void list(logic [HOLDER_BITS-1:0] holder, int bucket);
    listed_bucket[holder] = bucket;
    listed_order[holder] = order;
    order++;
    bucket_size[bucket]++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (listed_bucket[h]) begin
        listed_bucket[h] = -1;
        taken[h] = 1'b0;
      end
      foreach (bucket_size[b]) bucket_size[b] = 0;
      order = 0;
    end else begin
      // Moves as the buckets apply them
      if (head_pop) begin
        automatic int holder = int'(head.holder[HOLDER_BITS-1:0]);
        if (taken[holder]) begin
          if (!head.old_valid || !head.new_valid) taken[holder] = 1'b0;
          if (!head.old_valid && head.new_valid) list(HOLDER_BITS'(holder), int'(head.new_bucket));
        end else begin
          if (head.old_valid) begin
            if (listed_bucket[holder] != int'(head.old_bucket)) begin
              $error("holder %0d leaves bucket %0d but is listed in %0d", holder, head.old_bucket,
                     listed_bucket[holder]);
            end else begin
              unlist(HOLDER_BITS'(holder));
            end
          end
          if (head.new_valid) begin
            if (listed_bucket[holder] >= 0) begin
              $error("holder %0d joins bucket %0d while listed in %0d", holder, head.new_bucket,
                     listed_bucket[holder]);
            end else begin
              list(HOLDER_BITS'(holder), int'(head.new_bucket));
            end
          end
        end
      end

      // Victims
      if (take_valid) begin
        automatic int holder = int'(take_holder);
        automatic int bucket = listed_bucket[holder];
        automatic int highest = -1;
        foreach (bucket_size[b]) if (bucket_size[b] > 0) highest = b;
        if (bucket < 0) begin
          $error("victim holder %0d is in no list", holder);
        end else begin
          if (bucket != highest) begin
            $error("victim holder %0d from bucket %0d, the highest non-empty is %0d", holder,
                   bucket, highest);
          end
          if (int'(take_chunks) != bucket + 1) begin
            $error("victim holder %0d counted %0d chunks, listed with %0d", holder, take_chunks,
                   bucket + 1);
          end
          foreach (listed_bucket[h]) begin
            if (listed_bucket[h] == bucket && listed_order[h] > listed_order[holder]) begin
              $error("victim holder %0d listed before holder %0d of the same count", holder, h);
            end
          end
          unlist(HOLDER_BITS'(holder));
          taken[holder] = 1'b1;
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // A victim is out of its list three cycles after it is started
  a_take_time :
  assert property (@(posedge clk) disable iff (!rst_n) take_start |-> ##3 take_valid)
  else $error("victim not taken three cycles after its start");

  a_take_alone :
  assert property (@(posedge clk) disable iff (!rst_n) take_start |-> ##1 !take_start [* 3])
  else $error("victim started while one was in progress");

  a_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) ahead <= queue_count + 1'b1)
  else $error("%0d moves ahead of a victim with %0d queued", ahead, queue_count);

endmodule

bind hd_seg_buckets hd_seg_buckets_chk #(
    .HOLDER_BITS(HOLDER_BITS)
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .head_pop   (head_pop),
    .head       (head),
    .take_start (take_start),
    .take_valid (take_valid),
    .take_holder(take_holder),
    .take_chunks(take_chunks),
    .ahead      (ahead),
    .queue_count(queue_count)
);
