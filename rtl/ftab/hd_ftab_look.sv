// =============================================================================
// hd_ftab_look.sv: context request front end and read issue
// =============================================================================

// A request takes a lookup index, reads the fingerprints of its two buckets
// and its half-open set, and then either becomes a delivery token at once or
// queues one two-line read per matching candidate. Each read takes its own
// context tag at issue, so a tag is held only while HBM serves it.
module hd_ftab_look #(
    parameter  int LOCKS  = 6,
    localparam int BBU    = hd_pkg::BUCKET_BITS,
    localparam int META_W = hd_ftab_pkg::LOOKUP_W + hd_pkg::FP_W + 2 * BBU + hd_pkg::SLOT_W + 3
) (
    input  logic                                                                    clk,
    input  logic                                                                    rst_n,
    input  logic                          [   hd_pkg::HBM_LINE_ADDR_W-1:0]          table_line_base,
    input  logic                                                                    hold,
    output logic                                                                    idle,
    // context requests
    input  logic                                                                    req_valid,
    output logic                                                                    req_ready,
    input  hd_pkg::hd_ctx_req_t                                                     req,
    // buckets held by a relocation
    input  logic                          [                     LOCKS-1:0]          lock_valid,
    input  logic                          [                     LOCKS-1:0][BBU-1:0] lock_bucket,
    // in-flight bucket query
    input  logic                          [                       BBU-1:0]          query_bucket,
    output logic                                                                    query_busy,
    // fingerprints
    output logic                                                                    fp_read_valid,
    input  logic                                                                    fp_read_ready,
    output logic                          [                       BBU-1:0]          fp_read_bucket_a,
    output logic                          [                       BBU-1:0]          fp_read_bucket_b,
    output logic                          [                    META_W-1:0]          fp_read_id,
    input  logic                                                                    fp_result_valid,
    input  logic                          [                           7:0]          fp_result_a,
    input  logic                          [                           7:0]          fp_result_b,
    input  logic                          [                    META_W-1:0]          fp_result_id,
    // half-open table
    output logic                                                                    half_valid,
    input  logic                                                                    half_ready,
    input  logic                                                                    half_result_valid,
    input  logic                                                                    half_result_hit,
    input  hd_ftab_pkg::ftab_half_entry_t                                           half_result_entry,
    // to the delivery side
    output logic                                                                    info_write,
    output logic                          [      hd_ftab_pkg::LOOKUP_W-1:0]          info_lookup,
    output hd_pkg::hd_ctx_req_t                                                     info_req,
    output logic                                                                    join_write,
    output logic                          [      hd_ftab_pkg::LOOKUP_W-1:0]          join_lookup,
    output logic                                                                    join_half_hit,
    output hd_ftab_pkg::ftab_half_entry_t                                           join_half_entry,
    output hd_ftab_pkg::ftab_token_e                                                join_token,
    output logic                                                                    join_token_valid,
    output logic                          [                           2:0]          join_reads,
    input  logic                          [       hd_ftab_pkg::LOOKUPS-1:0]          free_mask,
    // context tags
    output logic                                                                    issue_valid,
    output logic                          [             hd_pkg::TAG_W-1:0]          issue_tag,
    output logic                          [      hd_ftab_pkg::LOOKUP_W-1:0]          issue_lookup,
    output logic                          [   hd_ftab_pkg::CANDIDATE_W-1:0]          issue_candidate,
    output hd_ftab_pkg::ftab_read_e                                                 issue_kind,
    input  logic                                                                    tag_return,
    input  logic                          [             hd_pkg::TAG_W-1:0]          tag_return_tag,
    input  logic                                                                    second_valid,
    input  logic                          [      hd_ftab_pkg::LOOKUP_W-1:0]          second_lookup,
    input  logic                                                                    second_state,
    input  logic                          [   hd_ftab_pkg::CANDIDATE_W-1:0]          second_candidate,
    // context reads
    output logic                                                                    mem_req_valid,
    input  logic                                                                    mem_req_ready,
    output hd_pkg::hd_mem_req_t                                                     mem_req
);
  import hd_pkg::*;
  import hd_ftab_pkg::*;

  localparam int JOIN_DEPTH = 8;

  typedef struct packed {
    logic [LOOKUP_W-1:0] lookup;
    logic [FP_W-1:0]     fp;
    logic [BBU-1:0]      bucket1;
    logic [BBU-1:0]      bucket2;
    logic                slot_valid;
    logic [SLOT_W-1:0]   slot;
    logic                reread;
    logic                handshake;
  } meta_t;

  typedef struct packed {
    logic [LOOKUP_W-1:0]   lookup;
    ftab_read_e            kind;
    logic [CANDIDATES-1:0] mask;
    logic [BBU-1:0]        bucket1;
    logic [BBU-1:0]        bucket2;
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
  // Admission register and places aside
  // ---------------------------------------------------------------------------

  // A lookup whose bucket a mover holds leaves the admission register for a
  // place aside, so the lookups behind it start. It returns once the locks it
  // met are gone and no older lookup aside shares a bucket with it. A lookup
  // from the slice that shares a bucket with one aside goes aside behind it,
  // so lookups of one bucket, and so of one flow, start in order.
  logic                                             admit_valid;
  hd_ctx_req_t                                      admit_req;
  logic                                             admit_returned;
  logic        [     ASIDE_W-1:0]                   admit_place;
  logic                                             admit_sent;
  logic                                             admit_aside;
  logic                                             admit_free;
  logic        [       LOCKS-1:0]                   admit_locks;
  logic        [ASIDE_PLACES-1:0]                   admit_share;
  logic                                             behind_aside;
  logic                                             slice_room;
  logic                                             read_started;

  logic        [ASIDE_PLACES-1:0]                   aside_valid;
  hd_ctx_req_t                                      aside_req         [ASIDE_PLACES];
  logic        [ASIDE_PLACES-1:0][       LOCKS-1:0] aside_locks;
  logic        [ASIDE_PLACES-1:0][ASIDE_PLACES-1:0] aside_after;
  logic        [ASIDE_PLACES-1:0]                   aside_ready;
  logic        [ASIDE_PLACES-1:0]                   aside_eligible;
  logic        [ASIDE_PLACES-1:0]                   aside_in_register;
  logic        [     ASIDE_W-1:0]                   aside_pick;
  logic                                             aside_found;
  logic        [     ASIDE_W-1:0]                   aside_free;
  logic        [     ASIDE_W-1:0]                   aside_place;

  logic                                             locked;
  logic        [         BBU-1:0]                   bucket1;
  logic        [         BBU-1:0]                   bucket2;
  logic        [     LOOKUPS-1:0]                   lookup_free;
  logic        [    LOOKUP_W-1:0]                   next_lookup;
  logic                                             lookup_available;
  logic        [             3:0]                   join_pending;
  logic                                             join_room;
  logic                                             accept;
  logic                                             join_pop;
  meta_t                                            meta_in;

  // A lookup by slot searches all candidates of its key too, so it finds a
  // record that a relocation moved after the task read it
  assign bucket1 = admit_req.bucket1[BBU-1:0];
  assign bucket2 = admit_req.bucket2[BBU-1:0];

  always_comb begin
    for (int lock = 0; lock < LOCKS; lock++) begin
      admit_locks[lock] = lock_valid[lock] &&
          ((lock_bucket[lock] == bucket1) || (lock_bucket[lock] == bucket2));
    end
  end

  assign locked = admit_locks != '0;

  function automatic logic shares_bucket(logic [BBU-1:0] first1, logic [BBU-1:0] first2,
                                         logic [BBU-1:0] second1, logic [BBU-1:0] second2);
    return (first1 == second1) || (first1 == second2) || (first2 == second1) || (first2 == second2);
  endfunction

  always_comb begin
    for (int place = 0; place < ASIDE_PLACES; place++) begin
      admit_share[place] = aside_valid[place] && shares_bucket(
          bucket1, bucket2, aside_req[place].bucket1[BBU-1:0], aside_req[place].bucket2[BBU-1:0]);
      aside_in_register[place] = admit_valid && admit_returned && (admit_place == ASIDE_W'(place));
    end
  end

  // A lookup that returned is older than every lookup aside of its buckets
  assign behind_aside = !admit_returned && (admit_share != '0);

  // Readiness is registered to keep the lock compare off the pick. A lookup
  // that returns while a new lock holds its bucket goes aside again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aside_ready <= '0;
    end else begin
      for (int place = 0; place < ASIDE_PLACES; place++) begin
        aside_ready[place] <= aside_valid[place] && !aside_in_register[place] &&
            ((aside_locks[place] & lock_valid) == '0) &&
            ((aside_after[place] & aside_valid) == '0);
      end
    end
  end

  assign aside_eligible = aside_ready & ~aside_in_register;

  hd_prio_enc #(
      .N(ASIDE_PLACES)
  ) u_aside_pick (
      .request(aside_eligible),
      .index  (aside_pick),
      .found  (aside_found)
  );

  hd_prio_enc #(
      .N(ASIDE_PLACES)
  ) u_aside_free (
      .request(~aside_valid),
      .index  (aside_free),
      /* verilator lint_off PINCONNECTEMPTY */
      .found  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // The slice hands over a lookup only while a place would be left for it
  // after the register's own lookup went aside, so the register never waits
  // for a place while a lookup aside waits for the register
  always_comb begin
    int free_places;
    free_places = 0;
    for (int place = 0; place < ASIDE_PLACES; place++) begin
      free_places += int'(!aside_valid[place]);
    end
    slice_room = (free_places >= 2) || ((free_places == 1) && !(admit_valid && !admit_returned));
  end

  assign admit_aside = admit_valid && !read_started && (locked || behind_aside);
  assign admit_free  = !admit_valid || admit_sent || admit_aside;
  assign slice_ready = admit_free && !aside_found && slice_room;
  assign aside_place = admit_returned ? admit_place : aside_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admit_valid <= 1'b0;
    end else if (admit_free) begin
      admit_valid <= aside_found || (slice_valid && slice_room);
    end
  end

  always_ff @(posedge clk) begin
    if (admit_free) begin
      admit_returned <= aside_found;
      admit_place    <= aside_pick;
      admit_req      <= aside_found ? aside_req[aside_pick] : slice_req;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aside_valid <= '0;
    end else begin
      for (int place = 0; place < ASIDE_PLACES; place++) begin
        if (admit_aside && (aside_place == ASIDE_W'(place))) begin
          aside_valid[place] <= 1'b1;
        end else if (aside_in_register[place] && admit_sent) begin
          aside_valid[place] <= 1'b0;
        end
      end
    end
  end

  // A place taken anew leaves the order of the others
  always_ff @(posedge clk) begin
    for (int place = 0; place < ASIDE_PLACES; place++) begin
      if (admit_aside && (aside_place == ASIDE_W'(place))) begin
        aside_locks[place] <= admit_locks;
      end else begin
        aside_locks[place] <= aside_locks[place] & lock_valid;
      end
      if (admit_aside && !admit_returned && (aside_free == ASIDE_W'(place))) begin
        aside_req[place]   <= admit_req;
        aside_after[place] <= admit_share;
      end else if (admit_aside && !admit_returned) begin
        aside_after[place][aside_free] <= 1'b0;
      end
    end
  end

  // The next free index is registered. Two choices are made ahead, with and
  // without the index offered now, so an acceptance only picks between them.
  logic [ LOOKUPS-1:0] lookup_others;
  logic [LOOKUP_W-1:0] lookup_first;
  logic [LOOKUP_W-1:0] lookup_second;
  logic                lookup_first_found;
  logic                lookup_second_found;

  always_comb begin
    lookup_others = lookup_free;
    lookup_others[next_lookup] = 1'b0;
  end

  hd_prio_enc #(
      .N(LOOKUPS)
  ) u_lookup_first (
      .request(lookup_free),
      .index  (lookup_first),
      .found  (lookup_first_found)
  );

  hd_prio_enc #(
      .N(LOOKUPS)
  ) u_lookup_second (
      .request(lookup_others),
      .index  (lookup_second),
      .found  (lookup_second_found)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_lookup      <= '0;
      lookup_available <= 1'b0;
    end else begin
      next_lookup      <= accept ? lookup_second : lookup_first;
      lookup_available <= accept ? lookup_second_found : lookup_first_found;
    end
  end

  assign join_room = join_pending < 4'(JOIN_DEPTH);

  // A lookup starts with whichever of its two reads finds its port free and
  // sends the other one later. Inserts take each port for a cycle of their
  // own, so waiting for both in one cycle would lose lookups under a flood of
  // new flows. The lookup index and in-flight buckets are taken at the start,
  // which keeps a relocation off the buckets until the fingerprints are read.
  logic                fp_sent;
  logic                half_sent;
  logic                start_ok;
  logic                fp_fire;
  logic                half_fire;
  logic [LOOKUP_W-1:0] started_lookup;

  assign start_ok = admit_valid && !read_started && !hold && !locked && !behind_aside &&
      lookup_available && join_room;
  assign fp_read_valid = start_ok || (read_started && !fp_sent);
  assign half_valid = start_ok || (read_started && !half_sent);
  assign fp_fire = fp_read_valid && fp_read_ready;
  assign half_fire = half_valid && half_ready;
  assign accept = start_ok && (fp_fire || half_fire);
  assign admit_sent = (fp_fire || fp_sent) && (half_fire || half_sent);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_started <= 1'b0;
      fp_sent      <= 1'b0;
      half_sent    <= 1'b0;
    end else if (admit_valid && admit_sent) begin
      read_started <= 1'b0;
      fp_sent      <= 1'b0;
      half_sent    <= 1'b0;
    end else if (accept || read_started) begin
      read_started <= 1'b1;
      fp_sent      <= fp_sent || fp_fire;
      half_sent    <= half_sent || half_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      started_lookup <= next_lookup;
    end
  end

  assign meta_in.lookup = read_started ? started_lookup : next_lookup;
  assign meta_in.fp = admit_req.fp;
  assign meta_in.bucket1 = bucket1;
  assign meta_in.bucket2 = bucket2;
  assign meta_in.slot_valid = admit_req.slot_valid;
  assign meta_in.slot = admit_req.slot;
  assign meta_in.reread = admit_req.reread;
  assign meta_in.handshake = admit_req.is_tcp && admit_req.tcp_flags[TCP_SYN];

  assign fp_read_bucket_a = bucket1;
  assign fp_read_bucket_b = bucket2;
  assign fp_read_id = meta_in;
  assign info_write = accept;
  assign info_lookup = next_lookup;
  assign info_req = admit_req;

  // ---------------------------------------------------------------------------
  // Lookups in flight and their buckets
  // ---------------------------------------------------------------------------

  logic [LOOKUPS-1:0]          inflight_bucket_hit;
  logic [LOOKUPS-1:0][BBU-1:0] inflight_bucket1;
  logic [LOOKUPS-1:0][BBU-1:0] inflight_bucket2;
  logic [    BBU-1:0]          query_bucket_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_free <= '1;
    end else begin
      for (int lookup = 0; lookup < LOOKUPS; lookup++) begin
        if (accept && (next_lookup == LOOKUP_W'(lookup))) begin
          lookup_free[lookup] <= 1'b0;
        end else if (free_mask[lookup]) begin
          lookup_free[lookup] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      inflight_bucket1[next_lookup] <= bucket1;
      inflight_bucket2[next_lookup] <= bucket2;
    end
  end

  // Query in two stages: per-lookup compare, then the reduction
  always_ff @(posedge clk) begin
    query_bucket_q <= query_bucket;
    for (int lookup = 0; lookup < LOOKUPS; lookup++) begin
      inflight_bucket_hit[lookup] <= !lookup_free[lookup] &&
          ((inflight_bucket1[lookup] == query_bucket_q) ||
           (inflight_bucket2[lookup] == query_bucket_q));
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

  // The group queue holds a place for every lookup, so the join never waits
  assign join_pop = fp_fifo_valid && half_fifo_valid;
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
  logic [CANDIDATES-1:0]           candidate_match;
  logic [CANDIDATES-1:0]           slot_mask;
  logic [CANDIDATES-1:0]           read_mask;
  logic [CANDIDATES-1:0][FP_W-1:0] candidate_fp;

  assign candidate_fp = {join_fp_b, join_fp_a};

  // The slot of a lookup by slot is read even when its fingerprint changed,
  // so the lookup always ends with a read
  always_comb begin
    slot_mask = '0;
    if (join_meta.slot[BBU:1] == join_meta.bucket2) begin
      slot_mask[{1'b1, join_meta.slot[0]}] = 1'b1;
    end else begin
      slot_mask[{1'b0, join_meta.slot[0]}] = 1'b1;
    end
  end

  always_comb begin
    for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
      candidate_match[candidate] = candidate_fp[candidate] == join_meta.fp;
    end
    if (join_meta.bucket1 == join_meta.bucket2) begin
      candidate_match[3:2] = 2'b00;
    end
    if (join_meta.slot_valid) begin
      read_mask = candidate_match | slot_mask;
    end else if (join_meta.handshake && !join_meta.reread) begin
      read_mask = '0;
    end else begin
      read_mask = candidate_match;
    end
  end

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
      join_lookup     <= join_meta.lookup;
      join_half_hit   <= join_hit;
      join_half_entry <= half_fifo_data[HALF_ENTRY_W-1:0];
      join_reads      <= count_of(read_mask);
      if (join_meta.reread) begin
        join_token <= TOKEN_NONE;
      end else if (join_hit) begin
        join_token <= TOKEN_HALF;
      end else begin
        join_token <= TOKEN_FRESH;
      end
      group_in.lookup     <= join_meta.lookup;
      group_in.kind       <= READ_RECORD;
      group_in.mask       <= read_mask;
      group_in.bucket1    <= join_meta.bucket1;
      group_in.bucket2    <= join_meta.bucket2;
    end
  end

  // ---------------------------------------------------------------------------
  // Context tags
  // ---------------------------------------------------------------------------

  logic [CTX_TAGS-1:0] tag_free;
  logic [   TAG_W-1:0] next_tag;
  logic                tag_available;
  logic                load;

  // Registered like the next lookup index
  logic [CTX_TAGS-1:0] tag_others;
  logic [   TAG_W-1:0] tag_first;
  logic [   TAG_W-1:0] tag_second;
  logic                tag_first_found;
  logic                tag_second_found;

  always_comb begin
    tag_others = tag_free;
    tag_others[next_tag] = 1'b0;
  end

  hd_prio_enc #(
      .N(CTX_TAGS)
  ) u_tag_first (
      .request(tag_free),
      .index  (tag_first),
      .found  (tag_first_found)
  );

  hd_prio_enc #(
      .N(CTX_TAGS)
  ) u_tag_second (
      .request(tag_others),
      .index  (tag_second),
      .found  (tag_second_found)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_tag      <= '0;
      tag_available <= 1'b0;
    end else begin
      next_tag      <= load ? tag_second : tag_first;
      tag_available <= load ? tag_second_found : tag_first_found;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_free <= '1;
    end else begin
      for (int tag = 0; tag < CTX_TAGS; tag++) begin
        if (load && (next_tag == TAG_W'(tag))) begin
          tag_free[tag] <= 1'b0;
        end else if (tag_return && (tag_return_tag == TAG_W'(tag))) begin
          tag_free[tag] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------

  logic                     group_valid;
  group_t                   group_head;
  logic                     group_pop;
  logic   [ CANDIDATES-1:0] remaining;
  logic   [ CANDIDATES-1:0] remaining_now;
  logic                     started;
  logic   [CANDIDATE_W-1:0] pick;
  logic   [ CANDIDATES-1:0] remaining_after;
  logic   [     SLOT_W-1:0] pick_slot;

  // Each group is a lookup, and lookups are limited to LOOKUPS
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             group_in_ready;
  logic   [$clog2(LOOKUPS + 1)-1:0] group_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Second reads of a lookup whose first reads failed
  // ---------------------------------------------------------------------------

  // Each group is kept by lookup, and a retry pushes it again in a cycle
  // without a new group, first for the key lines and then for the state line
  // of the slot whose key matched. The lookup's earlier group has left the
  // queue by then, so the queue's place per lookup still holds.
  group_t                                   group_saved;
  group_t                                   second_group;
  logic   [LOOKUPS-1:0]                     second_pending;
  logic   [LOOKUPS-1:0]                     pending_state;
  logic   [LOOKUPS-1:0][CANDIDATE_W-1:0]    pending_candidate;
  logic                                     fetched_state;
  logic   [CANDIDATE_W-1:0]                 fetched_candidate;
  logic   [LOOKUP_W-1:0] second_pick;
  logic                  second_found;
  logic                  second_read;
  logic                  second_fetched;
  logic                  second_held;
  logic                  second_push;

  hd_ram_1r1w #(
      .WIDTH($bits(group_t)),
      .DEPTH(LOOKUPS)
  ) u_saved_groups (
      .clk          (clk),
      .write_enable (group_push),
      .write_address(group_in.lookup),
      .write_data   (group_in),
      .read_enable  (second_read),
      .read_address (second_pick),
      .read_data    (group_saved)
  );

  hd_prio_enc #(
      .N(LOOKUPS)
  ) u_second_pick (
      .request(second_pending),
      .index  (second_pick),
      .found  (second_found)
  );

  assign second_read = second_found && !second_fetched && !second_held;
  assign second_push = second_held && !group_push;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_pending <= '0;
      second_fetched <= 1'b0;
      second_held    <= 1'b0;
    end else begin
      for (int lookup = 0; lookup < LOOKUPS; lookup++) begin
        if (second_valid && (second_lookup == LOOKUP_W'(lookup))) begin
          second_pending[lookup] <= 1'b1;
        end else if (second_read && (second_pick == LOOKUP_W'(lookup))) begin
          second_pending[lookup] <= 1'b0;
        end
      end
      second_fetched <= second_read;
      if (second_fetched) begin
        second_held <= 1'b1;
      end else if (second_push) begin
        second_held <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (second_valid) begin
      pending_state[second_lookup]     <= second_state;
      pending_candidate[second_lookup] <= second_candidate;
    end
    if (second_read) begin
      fetched_state     <= pending_state[second_pick];
      fetched_candidate <= pending_candidate[second_pick];
    end
  end

  always_ff @(posedge clk) begin
    if (second_fetched) begin
      second_group <= group_saved;
      if (fetched_state) begin
        second_group.kind <= READ_STATE;
        second_group.mask <= CANDIDATES'(1) << fetched_candidate;
      end else begin
        second_group.kind <= READ_KEY;
      end
    end
  end

  hd_fifo_ram #(
      .WIDTH($bits(group_t)),
      .DEPTH(LOOKUPS)
  ) u_groups (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (group_push || second_push),
      .in_ready (group_in_ready),
      .in_data  (group_push ? group_in : second_group),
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
    pick_slot = '0;
    pick_slot[BBU:0] = {pick[1] ? group_head.bucket2 : group_head.bucket1, pick[0]};
  end

  assign load = group_valid && tag_available && (!mem_req_valid || mem_req_ready);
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
      mem_req.line            <= table_line_base +
          HBM_LINE_ADDR_W'({pick_slot, group_head.kind == READ_STATE});
      mem_req.lines_minus_one <= (group_head.kind == READ_RECORD) ? 2'd1 : 2'd0;
      mem_req.tag             <= next_tag;
      mem_req.group_last      <= 1'b1;
      mem_req.strobe          <= '0;
      mem_req.data            <= '0;
    end
  end

  assign issue_valid = load;
  assign issue_tag = next_tag;
  assign issue_lookup = group_head.lookup;
  assign issue_candidate = pick;
  assign issue_kind = group_head.kind;

  // A lookup in the slice, the admission register or aside has not started
  // and waits out a table clear's hold
  assign idle = (lookup_free == '1) && (tag_free == '1) && (second_pending == '0) &&
      !second_fetched && !second_held;

endmodule
