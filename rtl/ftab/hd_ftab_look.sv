// =============================================================================
// hd_ftab_look.sv: context request front end and read issue
// =============================================================================

// A request takes a context tag, reads the fingerprints of its two buckets and
// its half-open set, and then either becomes a delivery token at once or
// issues one two-line read per matching candidate under its tag.
module hd_ftab_look #(
    parameter  int BUCKET_BITS_USED = hd_pkg::BUCKET_BITS,
    parameter  int LOCKS            = 6,
    localparam int BBU              = BUCKET_BITS_USED,
    localparam int META_W           = hd_pkg::TAG_W + hd_pkg::FP_W + 2 * BBU + hd_pkg::SLOT_W + 3
) (
    input  logic                                                                 clk,
    input  logic                                                                 rst_n,
    input  logic                          [hd_pkg::HBM_LINE_ADDR_W-1:0]          table_line_base,
    input  logic                                                                 hold,
    output logic                                                                 idle,
    // context requests
    input  logic                                                                 req_valid,
    output logic                                                                 req_ready,
    input  hd_pkg::hd_ctx_req_t                                                  req,
    // buckets held by a relocation
    input  logic                          [                  LOCKS-1:0]          lock_valid,
    input  logic                          [                  LOCKS-1:0][BBU-1:0] lock_bucket,
    // in-flight bucket query
    input  logic                          [                    BBU-1:0]          query_bucket,
    output logic                                                                 query_busy,
    // fingerprints
    output logic                                                                 fp_read_valid,
    input  logic                                                                 fp_read_ready,
    output logic                          [                    BBU-1:0]          fp_read_bucket_a,
    output logic                          [                    BBU-1:0]          fp_read_bucket_b,
    output logic                          [                 META_W-1:0]          fp_read_id,
    input  logic                                                                 fp_result_valid,
    input  logic                          [                        7:0]          fp_result_a,
    input  logic                          [                        7:0]          fp_result_b,
    input  logic                          [                 META_W-1:0]          fp_result_id,
    // half-open table
    output logic                                                                 half_valid,
    input  logic                                                                 half_ready,
    input  logic                                                                 half_result_valid,
    input  logic                                                                 half_result_hit,
    input  hd_ftab_pkg::ftab_half_entry_t                                        half_result_entry,
    // to the delivery side
    output logic                                                                 info_write,
    output logic                          [          hd_pkg::TAG_W-1:0]          info_tag,
    output hd_pkg::hd_ctx_req_t                                                  info_req,
    output logic                                                                 join_write,
    output logic                          [          hd_pkg::TAG_W-1:0]          join_tag,
    output logic                                                                 join_half_hit,
    output hd_ftab_pkg::ftab_half_entry_t                                        join_half_entry,
    output hd_ftab_pkg::ftab_token_e                                             join_token,
    output logic                                                                 join_token_valid,
    output logic                          [                        2:0]          join_reads,
    output logic                          [                        7:0]          join_order,
    input  logic                                                                 free_valid,
    input  logic                          [          hd_pkg::TAG_W-1:0]          free_tag,
    // context reads
    output logic                                                                 mem_req_valid,
    input  logic                                                                 mem_req_ready,
    output hd_pkg::hd_mem_req_t                                                  mem_req
);
  import hd_pkg::*;
  import hd_ftab_pkg::*;

  localparam int JOIN_DEPTH = 8;
  localparam int GROUP_DEPTH = 8;
  localparam int CANDIDATES = 4;

  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [FP_W-1:0]   fp;
    logic [BBU-1:0]    bucket1;
    logic [BBU-1:0]    bucket2;
    logic              slot_valid;
    logic [SLOT_W-1:0] slot;
    logic              reread;
    logic              handshake;
  } meta_t;

  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [CANDIDATES-1:0] mask;
    logic [BBU-1:0]        bucket1;
    logic [BBU-1:0]        bucket2;
    logic                  slot_valid;
    logic [SLOT_W-1:0]     slot;
  } group_t;

  // ---------------------------------------------------------------------------
  // Input slice
  // ---------------------------------------------------------------------------

  logic        slice_valid;
  logic        slice_ready;
  logic        slice_in_ready;
  hd_ctx_req_t slice_req;

  // The slice is ready in reset, and the port must not be
  assign req_ready = rst_n && slice_in_ready;

  hd_reg_slice #(
      .WIDTH($bits(hd_ctx_req_t))
  ) u_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_valid),
      .in_ready (slice_in_ready),
      .in_data  (req),
      .out_valid(slice_valid),
      .out_ready(slice_ready),
      .out_data (slice_req)
  );

  // ---------------------------------------------------------------------------
  // Admission: locks, tags and join credit
  // ---------------------------------------------------------------------------

  logic  [     BBU-1:0] bucket1;
  logic  [     BBU-1:0] bucket2;
  logic                 locked;
  logic  [CTX_TAGS-1:0] tag_free;
  logic  [   TAG_W-1:0] next_tag;
  logic                 tag_available;
  logic  [         3:0] join_pending;
  logic                 join_room;
  logic                 accept;
  logic                 join_pop;
  meta_t                meta_in;

  always_comb begin
    if (slice_req.slot_valid) begin
      bucket1 = slice_req.slot[BBU:1];
      bucket2 = slice_req.slot[BBU:1];
    end else begin
      bucket1 = slice_req.bucket1[BBU-1:0];
      bucket2 = slice_req.bucket2[BBU-1:0];
    end
  end

  always_comb begin
    locked = 1'b0;
    for (int lock = 0; lock < LOCKS; lock++) begin
      if (lock_valid[lock] && ((lock_bucket[lock] == bucket1) || (lock_bucket[lock] == bucket2)))
      begin
        locked = 1'b1;
      end
    end
  end

  hd_prio_enc #(
      .N(CTX_TAGS)
  ) u_tag (
      .request(tag_free),
      .index  (next_tag),
      .found  (tag_available)
  );

  assign join_room = join_pending < 4'(JOIN_DEPTH);
  assign fp_read_valid = slice_valid && !hold && !locked && tag_available && join_room && half_ready;
  assign half_valid = slice_valid && !hold && !locked && tag_available && join_room && fp_read_ready;
  assign accept = fp_read_valid && fp_read_ready;
  assign slice_ready = accept;

  assign meta_in.tag = next_tag;
  assign meta_in.fp = slice_req.fp;
  assign meta_in.bucket1 = bucket1;
  assign meta_in.bucket2 = bucket2;
  assign meta_in.slot_valid = slice_req.slot_valid;
  assign meta_in.slot = slice_req.slot;
  assign meta_in.reread = slice_req.reread;
  assign meta_in.handshake = slice_req.is_tcp && slice_req.tcp_flags[TCP_SYN];

  assign fp_read_bucket_a = bucket1;
  assign fp_read_bucket_b = bucket2;
  assign fp_read_id = meta_in;
  assign info_write = accept;
  assign info_tag = next_tag;
  assign info_req = slice_req;

  // ---------------------------------------------------------------------------
  // Tags in flight and their buckets
  // ---------------------------------------------------------------------------

  logic [CTX_TAGS-1:0]          inflight_bucket_hit;
  logic [CTX_TAGS-1:0][BBU-1:0] inflight_bucket1;
  logic [CTX_TAGS-1:0][BBU-1:0] inflight_bucket2;
  logic [     BBU-1:0]          query_bucket_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_free <= '1;
    end else begin
      for (int tag = 0; tag < CTX_TAGS; tag++) begin
        if (accept && (next_tag == TAG_W'(tag))) begin
          tag_free[tag] <= 1'b0;
        end else if (free_valid && (free_tag == TAG_W'(tag))) begin
          tag_free[tag] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      inflight_bucket1[next_tag] <= bucket1;
      inflight_bucket2[next_tag] <= bucket2;
    end
  end

  // Query in two stages: per-tag compare, then the reduction
  always_ff @(posedge clk) begin
    query_bucket_q <= query_bucket;
    for (int tag = 0; tag < CTX_TAGS; tag++) begin
      inflight_bucket_hit[tag] <= !tag_free[tag] &&
          ((inflight_bucket1[tag] == query_bucket_q) || (inflight_bucket2[tag] == query_bucket_q));
    end
    query_busy <= |inflight_bucket_hit;
  end

  // ---------------------------------------------------------------------------
  // Join of fingerprints and half-open result
  // ---------------------------------------------------------------------------

  logic                   fp_fifo_valid;
  logic  [   META_W+15:0] fp_fifo_data;
  logic                   half_fifo_valid;
  logic  [HALF_ENTRY_W:0] half_fifo_data;
  logic  [           3:0] group_count;
  logic                   group_room;
  meta_t                  join_meta;
  logic  [           7:0] join_fp_a;
  logic  [           7:0] join_fp_b;
  logic                   join_hit;

  hd_fifo #(
      .WIDTH(META_W + 16),
      .DEPTH(JOIN_DEPTH)
  ) u_fp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fp_result_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  ({fp_result_id, fp_result_a, fp_result_b}),
      .out_valid(fp_fifo_valid),
      .out_ready(join_pop),
      .out_data (fp_fifo_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  hd_fifo #(
      .WIDTH(HALF_ENTRY_W + 1),
      .DEPTH(JOIN_DEPTH)
  ) u_half_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (half_result_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  ({half_result_hit, half_result_entry}),
      .out_valid(half_fifo_valid),
      .out_ready(join_pop),
      .out_data (half_fifo_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign group_room = group_count <= 4'(GROUP_DEPTH - 2);
  assign join_pop = fp_fifo_valid && half_fifo_valid && group_room;
  assign {join_meta, join_fp_a, join_fp_b} = fp_fifo_data;
  assign join_hit = half_fifo_data[HALF_ENTRY_W] && !join_meta.slot_valid && !join_meta.reread;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      join_pending <= '0;
    end else begin
      join_pending <= join_pending + 4'(accept) - 4'(join_pop);
    end
  end

  // Candidate match: slots 2*b1, 2*b1+1, 2*b2, 2*b2+1
  logic [CANDIDATES-1:0] candidate_match;
  logic [CANDIDATES-1:0] read_mask;
  logic [CANDIDATES-1:0][FP_W-1:0] candidate_fp;

  assign candidate_fp = {join_fp_b, join_fp_a};

  always_comb begin
    for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
      candidate_match[candidate] = candidate_fp[candidate] == join_meta.fp;
    end
    if (join_meta.bucket1 == join_meta.bucket2) begin
      candidate_match[3:2] = 2'b00;
    end
    if (join_meta.slot_valid) begin
      read_mask = 4'b0001;
    end else if (join_meta.handshake && !join_meta.reread) begin
      read_mask = '0;
    end else begin
      read_mask = candidate_match;
    end
  end

  // Read order of a group: candidate indices, lowest first, two bits each
  function automatic logic [7:0] order_of(logic [CANDIDATES-1:0] mask);
    logic [7:0] order;
    int position;
    order = '0;
    position = 0;
    for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
      if (mask[candidate]) begin
        order[2*position+:2] = 2'(candidate);
        position = position + 1;
      end
    end
    return order;
  endfunction

  function automatic logic [2:0] count_of(logic [CANDIDATES-1:0] mask);
    return 3'(mask[0]) + 3'(mask[1]) + 3'(mask[2]) + 3'(mask[3]);
  endfunction

  group_t group_in;
  logic   group_push;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      join_write       <= 1'b0;
      join_token_valid <= 1'b0;
      group_push       <= 1'b0;
    end else begin
      join_write       <= join_pop;
      join_token_valid <= join_pop && (read_mask == '0);
      group_push       <= join_pop && (read_mask != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (join_pop) begin
      join_tag        <= join_meta.tag;
      join_half_hit   <= join_hit;
      join_half_entry <= half_fifo_data[HALF_ENTRY_W-1:0];
      join_reads      <= count_of(read_mask);
      join_order      <= order_of(read_mask);
      if (join_meta.reread) begin
        join_token <= TOKEN_NONE;
      end else if (join_hit) begin
        join_token <= TOKEN_HALF;
      end else begin
        join_token <= TOKEN_FRESH;
      end
      group_in.tag        <= join_meta.tag;
      group_in.mask       <= read_mask;
      group_in.bucket1    <= join_meta.bucket1;
      group_in.bucket2    <= join_meta.bucket2;
      group_in.slot_valid <= join_meta.slot_valid;
      group_in.slot       <= join_meta.slot;
    end
  end

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------

  logic                    group_valid;
  group_t                  group_head;
  logic                    group_pop;
  logic   [CANDIDATES-1:0] remaining;
  logic   [CANDIDATES-1:0] remaining_now;
  logic                    started;
  logic   [           1:0] pick;
  logic   [CANDIDATES-1:0] remaining_after;
  logic   [    SLOT_W-1:0] pick_slot;
  logic                    load;

  hd_fifo #(
      .WIDTH($bits(group_t)),
      .DEPTH(GROUP_DEPTH)
  ) u_groups (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (group_push),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (group_in),
      .out_valid(group_valid),
      .out_ready(group_pop),
      .out_data (group_head),
      .count    (group_count)
  );

  assign remaining_now = started ? remaining : group_head.mask;

  hd_prio_enc #(
      .N(CANDIDATES)
  ) u_pick (
      .request(remaining_now),
      .index  (pick),
      /* verilator lint_off PINCONNECTEMPTY */
      .found  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_comb begin
    remaining_after = remaining_now;
    remaining_after[pick] = 1'b0;
    if (group_head.slot_valid) begin
      pick_slot = group_head.slot;
    end else begin
      pick_slot = '0;
      pick_slot[BBU:0] = {pick[1] ? group_head.bucket2 : group_head.bucket1, pick[0]};
    end
  end

  assign load = group_valid && (!mem_req_valid || mem_req_ready);
  assign group_pop = load && (remaining_after == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_req_valid <= 1'b0;
      started       <= 1'b0;
    end else begin
      if (load) begin
        mem_req_valid <= 1'b1;
        started       <= remaining_after != '0;
      end else if (mem_req_ready) begin
        mem_req_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      remaining               <= remaining_after;
      mem_req.write           <= 1'b0;
      mem_req.line            <= table_line_base + HBM_LINE_ADDR_W'({pick_slot, 1'b0});
      mem_req.lines_minus_one <= 2'd1;
      mem_req.tag             <= group_head.tag;
      mem_req.group_last      <= remaining_after == '0;
      mem_req.strobe          <= '0;
      mem_req.data            <= '0;
    end
  end

  assign idle = !slice_valid && (tag_free == '1);

endmodule
