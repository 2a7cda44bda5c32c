// =============================================================================
// hd_mem_wq_fv.sv: write-queue proof harness, reads return the latest write
// =============================================================================

// One line and one byte lane, chosen by the solver and fixed for the run, are
// watched. The harness keeps the lane's latest accepted value, plays an HBM
// slave that holds the lane, and plays one read of the line at a time as the
// read compare and the read path of hd_mem handle it: pinned at its compare,
// held at HBM while its line missed the queue, and answered from the entry's
// bytes over the HBM bytes. Every other read only pins, releases and blocks.
// The slave takes a write's data as the queue reads it for the W channel, and
// may write it to HBM and answer it at any later cycle, so AW and W are free.
module hd_mem_wq_fv
  import hd_pkg::*;
  import hd_mem_pkg::*;
#(
    parameter int ENTRY_COUNT = 6,
    parameter int SLOT_COUNT  = 1
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    // Writes
    input logic                                                     write_valid,
    input hd_mem_write_t                                            write_req,
    input logic                                                     ticket_space,
    input logic          [       TICKET_W-1:0]                      ticket_free_index,
    // Other reads
    input logic          [    ENTRY_COUNT-1:0]                      other_pin_add,
    input logic                                                     other_release,
    input logic          [        ENTRY_W-1:0]                      other_release_entry,
    input logic          [     SLOT_COUNT-1:0]                      other_busy,
    input logic          [     SLOT_COUNT-1:0][HBM_LINE_ADDR_W-1:0] other_first,
    input logic          [     SLOT_COUNT-1:0][                1:0] other_lines,
    input logic          [     SLOT_COUNT-1:0][      MAX_LINES-1:0] other_miss,
    // HBM slave
    input logic                                                     aw_ready,
    input logic                                                     w_ready,
    input logic                                                     b_valid,
    input logic          [       HBM_ID_W-1:0]                      b_id,
    input logic                                                     commit_now,
    input logic          [        ENTRY_W-1:0]                      commit_entry,
    input logic          [                7:0]                      hbm_initial,
    // Watched read
    input logic                                                     read_start,
    input logic                                                     sample_now,
    input logic                                                     deliver_now,
    input logic          [HBM_LINE_ADDR_W-1:0]                      watch_line,
    input logic          [                5:0]                      watch_lane
);

  localparam int SEQ_W = 3;
  localparam int SEQS = 1 << SEQ_W;
  localparam int INDEX_W = (ENTRY_COUNT > 1) ? $clog2(ENTRY_COUNT) : 1;
  localparam int OTHER_PIN_W = 3;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  logic                                                      space_ok;
  logic                                                      aw_valid;
  hd_mem_aw_t                                                aw;
  logic                                                      w_valid;
  hd_mem_w_t                                                 w;
  logic                                                      b_ready;
  logic           [    ENTRY_COUNT-1:0]                      entry_match;
  logic           [    ENTRY_COUNT-1:0][HBM_LINE_ADDR_W-1:0] entry_line;
  logic           [    ENTRY_COUNT-1:0]                      entry_full;
  logic           [    ENTRY_COUNT-1:0]                      entry_held;
  logic           [    ENTRY_COUNT-1:0]                      pin_add;
  logic                                                      pin_release;
  logic           [        ENTRY_W-1:0]                      pin_release_entry;
  logic           [     SLOT_COUNT-1:0]                      read_busy;
  logic           [     SLOT_COUNT-1:0][HBM_LINE_ADDR_W-1:0] read_first;
  logic           [     SLOT_COUNT-1:0][                1:0] read_lines;
  logic           [     SLOT_COUNT-1:0][      MAX_LINES-1:0] read_miss;
  logic           [         LINE_W-1:0]                      forward_data;
  logic           [     LINE_BYTES-1:0]                      forward_strobe;

  // Outputs that the proof does not watch
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                      ticket_write;
  logic           [       TICKET_W-1:0]                      ticket_write_index;
  hd_mem_client_e                                            ticket_client;
  logic           [          TAG_W-1:0]                      ticket_tag;
  logic           [        ENTRY_W-1:0]                      ticket_entry;
  logic                                                      ticket_phase;
  logic                                                      ticket_done;
  logic           [        ENTRY_W-1:0]                      ticket_done_entry;
  logic                                                      ticket_done_phase;
  logic                                                      ticket_done_error;
  logic                                                      poison_load;
  logic                                                      poison_insert;
  logic           [HBM_LINE_ADDR_W-1:0]                      poison_insert_line;
  logic           [     LINE_BYTES-1:0]                      poison_strobe;
  logic                                                      poison_mark;
  logic                                                      poison_wash;
  logic                                                      poison_clear;
  logic           [       POISON_W-1:0]                      poison_update_index;
  logic                                                      write_error;
  logic           [          ENTRY_W:0]                      held_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hd_mem_wq #(
      .ENTRY_COUNT(ENTRY_COUNT),
      .SLOT_COUNT (SLOT_COUNT)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .write_valid        (write_valid),
      .write_req          (write_req),
      .space_ok           (space_ok),
      .ticket_space       (ticket_space),
      .ticket_free_index  (ticket_free_index),
      .ticket_write       (ticket_write),
      .ticket_write_index (ticket_write_index),
      .ticket_client      (ticket_client),
      .ticket_tag         (ticket_tag),
      .ticket_entry       (ticket_entry),
      .ticket_phase       (ticket_phase),
      .ticket_done        (ticket_done),
      .ticket_done_entry  (ticket_done_entry),
      .ticket_done_phase  (ticket_done_phase),
      .ticket_done_error  (ticket_done_error),
      .poison_load        (poison_load),
      .poison_insert      (poison_insert),
      .poison_insert_line (poison_insert_line),
      .poison_strobe      (poison_strobe),
      .poison_room        (1'b1),
      .poison_insert_index('0),
      .poison_mark        (poison_mark),
      .poison_wash        (poison_wash),
      .poison_clear       (poison_clear),
      .poison_update_index(poison_update_index),
      .poison_valid       ('0),
      .poison_line        ('0),
      .poison_lanes       ('0),
      .entry_match        (entry_match),
      .entry_line         (entry_line),
      .entry_full         (entry_full),
      .entry_held         (entry_held),
      .pin_add            (pin_add),
      .pin_release        (pin_release),
      .pin_release_entry  (pin_release_entry),
      .read_busy          (read_busy),
      .read_first         (read_first),
      .read_lines         (read_lines),
      .read_miss          (read_miss),
      .forward_enable     (pin_release),
      .forward_entry      (pin_release_entry),
      .forward_data       (forward_data),
      .forward_strobe     (forward_strobe),
      .aw_valid           (aw_valid),
      .aw_ready           (aw_ready),
      .aw                 (aw),
      .w_valid            (w_valid),
      .w_ready            (w_ready),
      .w                  (w),
      .b_valid            (b_valid),
      .b_ready            (b_ready),
      .b_id               (b_id),
      .b_resp             (2'b00),
      .write_error        (write_error),
      .held_count         (held_count)
  );

  // ---------------------------------------------------------------------------
  // Watched lane
  // ---------------------------------------------------------------------------

  // The initial value marks the first state of every trace
  /* verilator lint_off PROCASSINIT */
  logic                       first_cycle = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic [HBM_LINE_ADDR_W-1:0] watch_line_last;
  logic [                5:0] watch_lane_last;

  always_ff @(posedge clk) begin
    first_cycle     <= 1'b0;
    watch_line_last <= watch_line;
    watch_lane_last <= watch_lane;
  end

  function automatic logic [7:0] lane_of(logic [LINE_W-1:0] data, logic [5:0] lane);
    return data[8*lane+:8];
  endfunction

  // The latest value written to the lane, from the accepts
  logic       write_watched;
  logic [7:0] latest;
  logic [7:0] latest_next;

  assign write_watched = write_valid && write_req.line == watch_line &&
      write_req.strobe[watch_lane];
  assign latest_next = write_watched ? lane_of(write_req.data, watch_lane) : latest;

  always_ff @(posedge clk) begin
    if (first_cycle) begin
      latest <= hbm_initial;
    end else begin
      latest <= latest_next;
    end
  end

  // ---------------------------------------------------------------------------
  // HBM slave
  // ---------------------------------------------------------------------------

  // An entry has one write at a time from its issue to its response. Its
  // data is known from the cycle after the issue, when the queue reads it.
  logic       [ENTRY_COUNT-1:0]      issued;
  logic       [ENTRY_COUNT-1:0]      known;
  logic       [ENTRY_COUNT-1:0]      committed;
  logic       [ENTRY_COUNT-1:0]      issue_watched;
  logic       [ENTRY_COUNT-1:0]      issue_strobe;
  logic       [ENTRY_COUNT-1:0][7:0] issue_byte;
  logic       [            7:0]      hbm_lane;
  logic       [    INDEX_W-1:0]      issue_entry;
  logic       [    INDEX_W-1:0]      s1_entry;
  logic       [    INDEX_W-1:0]      commit_index;
  logic                              commit;
  logic                              b_fire;

  // The AW and W channels only drain
  /* verilator lint_off UNUSEDSIGNAL */
  hd_mem_aw_t                        aw_seen;
  hd_mem_w_t                         w_seen;
  /* verilator lint_on UNUSEDSIGNAL */

  assign aw_seen = aw;
  assign w_seen = w;
  assign issue_entry = INDEX_W'(u_dut.issue_index);
  assign s1_entry = INDEX_W'(u_dut.s1_entry);
  assign commit_index = INDEX_W'(commit_entry);
  assign commit       = commit_now && 32'(commit_entry) < ENTRY_COUNT && known[commit_index] &&
      !committed[commit_index];
  assign b_fire = b_valid && b_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued    <= '0;
      known     <= '0;
      committed <= '0;
    end else begin
      if (b_fire) begin
        issued[INDEX_W'(b_id)]    <= 1'b0;
        known[INDEX_W'(b_id)]     <= 1'b0;
        committed[INDEX_W'(b_id)] <= 1'b0;
      end
      if (u_dut.issue_fire) begin
        issued[issue_entry] <= 1'b1;
      end
      if (u_dut.s1_valid) begin
        known[s1_entry]         <= 1'b1;
        issue_watched[s1_entry] <= u_dut.s1_line == watch_line;
        issue_strobe[s1_entry]  <= u_dut.issue_read_data[LINE_W+watch_lane];
        issue_byte[s1_entry]    <= lane_of(u_dut.issue_read_data[LINE_W-1:0], watch_lane);
      end
      if (commit) begin
        committed[commit_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (first_cycle) begin
      hbm_lane <= hbm_initial;
    end else if (commit && issue_watched[commit_index] && issue_strobe[commit_index]) begin
      hbm_lane <= issue_byte[commit_index];
    end
  end

  // ---------------------------------------------------------------------------
  // Watched read
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    READ_IDLE    = 3'd0,
    READ_WAIT    = 3'd1,
    READ_COMPARE = 3'd2,
    READ_LOOKUP  = 3'd3,
    READ_HBM     = 3'd4,
    READ_DELIVER = 3'd5,
    READ_RESULT  = 3'd6
  } read_state_e;

  read_state_e                   read_state;
  logic        [            1:0] read_age;
  logic        [            7:0] expect_byte;
  logic                          newer;
  logic                          read_hit;
  logic        [    INDEX_W-1:0] read_entry;
  logic                          read_full;
  logic                          read_busy_watch;
  logic                          read_miss_watch;
  logic        [            7:0] sampled;
  logic        [ENTRY_COUNT-1:0] compare_hit;
  logic        [    INDEX_W-1:0] compare_entry;
  logic                          compare_found;
  logic                          watch_release;
  logic        [            7:0] result;

  for (genvar e = 0; e < ENTRY_COUNT; e++) begin : g_compare
    assign compare_hit[e] = entry_match[e] && entry_line[e] == watch_line;
  end

  hd_prio_enc #(
      .N(ENTRY_COUNT)
  ) u_compare_pick (
      .request(compare_hit),
      .index  (compare_entry),
      .found  (compare_found)
  );

  assign watch_release = read_state == READ_DELIVER && deliver_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_state      <= READ_IDLE;
      read_busy_watch <= 1'b0;
      read_miss_watch <= 1'b0;
    end else begin
      case (read_state)
        READ_IDLE: begin
          if (read_start) begin
            read_state      <= READ_WAIT;
            read_age        <= '0;
            expect_byte     <= latest_next;
            newer           <= 1'b0;
            read_busy_watch <= 1'b1;
            read_miss_watch <= 1'b1;
          end
        end
        READ_WAIT: begin
          read_age <= read_age + 1'b1;
          if (read_age == 2'd1) begin
            read_state <= READ_COMPARE;
          end
        end
        READ_COMPARE: begin
          read_state <= READ_LOOKUP;
          read_hit   <= compare_found;
          read_entry <= compare_entry;
          read_full  <= entry_full[compare_entry];
        end
        READ_LOOKUP: begin
          read_miss_watch <= !read_hit;
          if (read_hit && read_full) begin
            read_busy_watch <= 1'b0;
            read_state      <= READ_DELIVER;
          end else begin
            read_state <= READ_HBM;
          end
        end
        READ_HBM: begin
          if (sample_now) begin
            sampled         <= hbm_lane;
            read_busy_watch <= 1'b0;
            read_state      <= READ_DELIVER;
          end
        end
        READ_DELIVER: begin
          if (deliver_now) begin
            read_state <= READ_RESULT;
          end
        end
        default: read_state <= READ_IDLE;
      endcase
      if (read_state != READ_IDLE && write_watched) begin
        newer <= 1'b1;
      end
    end
  end

  assign result = (read_hit && forward_strobe[watch_lane]) ? lane_of(
      forward_data, watch_lane
  ) : sampled;

  // The compare pins the entry it hits, beside the other reads' pins
  always_comb begin
    pin_add = other_pin_add;
    if (read_state == READ_COMPARE && compare_found) begin
      pin_add[compare_entry] = 1'b1;
    end
  end

  assign pin_release = watch_release ? read_hit : other_release;
  assign pin_release_entry = watch_release ? ENTRY_W'(read_entry) : other_release_entry;

  // Slot 0 is the watched read's
  always_comb begin
    read_busy = other_busy;
    read_first = other_first;
    read_lines = other_lines;
    read_miss = other_miss;
    read_busy[0] = read_busy_watch;
    read_first[0] = watch_line;
    read_lines[0] = 2'd0;
    read_miss[0] = {{(MAX_LINES - 1) {1'b0}}, read_miss_watch};
  end

  // ---------------------------------------------------------------------------
  // Other reads' pins
  // ---------------------------------------------------------------------------

  logic [ENTRY_COUNT-1:0][OTHER_PIN_W-1:0] other_pins;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      other_pins <= '0;
    end else begin
      for (int e = 0; e < ENTRY_COUNT; e++) begin
        other_pins[e] <= other_pins[e] + OTHER_PIN_W'(other_pin_add[e]) -
            OTHER_PIN_W'(!watch_release && other_release && INDEX_W'(other_release_entry) ==
            INDEX_W'(e));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interface rules
  // ---------------------------------------------------------------------------

  m_reset_first :
  assume property (@(posedge clk) first_cycle == !rst_n);

  m_watch_fixed :
  assume property (@(posedge clk) first_cycle ||
      (watch_line == watch_line_last && watch_lane == watch_lane_last));

  m_write_space :
  assume property (@(posedge clk) !write_valid || space_ok);

  m_pin_match :
  assume property (@(posedge clk) (other_pin_add & ~entry_match) == '0);

  // The compare takes one read a cycle
  m_pin_one_read :
  assume property (@(posedge clk) read_state != READ_COMPARE || other_pin_add == '0);

  for (genvar e = 0; e < ENTRY_COUNT; e++) begin : g_pin_bound
    m_pin_bound :
    assume property (@(posedge clk) !(other_pin_add[e] && other_pins[e] == '1));
  end

  m_release_pinned :
  assume property (@(posedge clk) !other_release ||
      (32'(other_release_entry) < ENTRY_COUNT && other_pins[INDEX_W'(other_release_entry)] != '0));

  m_release_port :
  assume property (@(posedge clk) !(watch_release && other_release));

  m_b_written :
  assume property (@(posedge clk) !b_valid || (32'(b_id) < ENTRY_COUNT &&
      committed[INDEX_W'(b_id)]));

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  a_read_latest :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_state != READ_RESULT || newer || result == expect_byte);


  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  // The lane's value as the queue has taken it at W2, and views of the
  // entries' state, line and watched lane

  logic [7:0] queued;
  logic       w1_watched;
  logic       w2_watched;

  assign w1_watched = u_dut.w1_valid && u_dut.w1.line == watch_line && u_dut.w1.strobe[watch_lane];
  assign w2_watched = u_dut.w2_valid && u_dut.w2.line == watch_line && u_dut.w2.strobe[watch_lane];

  always_ff @(posedge clk) begin
    if (first_cycle) begin
      queued <= hbm_initial;
    end else if (w2_watched) begin
      queued <= lane_of(u_dut.w2.data, watch_lane);
    end
  end

  logic [ENTRY_COUNT-1:0]      entry_free;
  logic [ENTRY_COUNT-1:0]      entry_watched;
  logic [ENTRY_COUNT-1:0]      entry_strobe;
  logic [ENTRY_COUNT-1:0][7:0] entry_byte;
  logic [ENTRY_COUNT-1:0]      entry_out;
  logic [ENTRY_COUNT-1:0]      watch_pinned;
  logic                        any_watched;
  logic                        any_watched_strobe;

  for (genvar e = 0; e < ENTRY_COUNT; e++) begin : g_view
    assign entry_free[e] = u_dut.state[e] == ENTRY_FREE;
    assign entry_watched[e] = !entry_free[e] && u_dut.line[e] == watch_line;
    assign entry_strobe[e] = u_dut.u_line_ram.words[e][LINE_W+watch_lane];
    assign entry_byte[e] = lane_of(u_dut.u_line_ram.words[e][LINE_W-1:0], watch_lane);
    assign entry_out[e] = u_dut.state[e] == ENTRY_FLIGHT || u_dut.state[e] == ENTRY_DIRTY;
    assign watch_pinned[e] = read_hit && INDEX_W'(read_entry) == INDEX_W'(e) &&
        (read_state == READ_LOOKUP || read_state == READ_HBM || read_state == READ_DELIVER);
  end

  assign any_watched = |entry_watched;
  assign any_watched_strobe = |(entry_watched & entry_strobe);

  logic reading;
  logic compared;

  assign reading = read_state != READ_IDLE;
  assign compared = read_state == READ_LOOKUP || read_state == READ_HBM ||
      read_state == READ_DELIVER || read_state == READ_RESULT;

  // Accept pipeline
  h_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) latest == (w1_watched ? lane_of(
      u_dut.w1.data, watch_lane
  ) : (w2_watched ? lane_of(
      u_dut.w2.data, watch_lane
  ) : queued)));

  h_w2_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(u_dut.w2_valid && u_dut.w2_hit) || (!entry_free[INDEX_W'(u_dut.w2_target)] &&
      u_dut.line[INDEX_W'(u_dut.w2_target)] == u_dut.w2.line &&
      u_dut.w2_hit_onehot == (ENTRY_COUNT'(1) << u_dut.w2_target)));

  h_w2_new :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(u_dut.w2_valid && u_dut.w2_new) || (32'(u_dut.w2_alloc) < ENTRY_COUNT &&
      entry_free[INDEX_W'(u_dut.w2_alloc)] &&
      !u_dut.w2_hit && u_dut.w2_hit_onehot == '0 &&
      (u_dut.w2.line != watch_line || !any_watched)));

  for (genvar e = 0; e < ENTRY_COUNT; e++) begin : g_w2_new
    h_w2_new_line :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(u_dut.w2_valid && u_dut.w2_new) || entry_free[e] || u_dut.line[e] != u_dut.w2.line);
  end

  // Room for the writes in the accept pipeline
  logic [INDEX_W:0] free_entries;

  always_comb begin
    free_entries = '0;
    for (int e = 0; e < ENTRY_COUNT; e++) begin
      free_entries = free_entries + (INDEX_W + 1)'(entry_free[e]);
    end
  end

  h_space :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_dut.entry_space || free_entries >= (INDEX_W + 1)'(2) + (INDEX_W + 1)'(u_dut.w2_new));

  h_w1_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_dut.w1_valid || free_entries >= (INDEX_W + 1)'(1) + (INDEX_W + 1)'(u_dut.w2_new));

  h_w2_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!u_dut.w2_valid || (u_dut.w2_new != u_dut.w2_hit)) && (u_dut.w2_valid || !u_dut.w2_new));

  // One entry per line
  for (genvar e = 0; e < ENTRY_COUNT; e++) begin : g_unique
    for (genvar f = e + 1; f < ENTRY_COUNT; f++) begin : g_other
      h_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
          entry_free[e] || entry_free[f] || u_dut.line[e] != u_dut.line[f]);
    end
  end

  // Entry data and HBM
  for (genvar e = 0; e < ENTRY_COUNT; e++) begin : g_entry
    h_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(entry_watched[e] && entry_strobe[e]) || entry_byte[e] == queued);

    h_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(entry_watched[e] && !entry_strobe[e]) || hbm_lane == queued);

    h_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(!entry_free[e] && u_dut.full[e]) || entry_strobe[e]);

    h_clean :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(entry_watched[e] && entry_strobe[e] && u_dut.state[e] == ENTRY_CLEAN) ||
        hbm_lane == entry_byte[e]);

    h_out :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_out[e] == (issued[e] || (u_dut.b0_valid && INDEX_W'(u_dut.b0_entry) ==
        INDEX_W'(e))));

    h_not_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_dut.state[e] != ENTRY_HELD && u_dut.state[e] <= ENTRY_HELD && !u_dut.poisoned[e]);

    h_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(issued[e] && !known[e]) || (u_dut.s1_valid && s1_entry == INDEX_W'(e)));

    h_known_issued :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!known[e] || issued[e]) && (!committed[e] || known[e]));

    h_issue_line :
    assert property (@(posedge clk) disable iff (!rst_n)
        !known[e] || (issue_watched[e] == (u_dut.line[e] == watch_line)));

    h_issue_strobe :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(known[e] && issue_watched[e] && issue_strobe[e]) || entry_strobe[e]);

    h_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(known[e] && u_dut.state[e] == ENTRY_FLIGHT && entry_watched[e]) ||
        (issue_strobe[e] == entry_strobe[e] && (!entry_strobe[e] || issue_byte[e] == entry_byte[e])));

    h_flight_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(committed[e] && u_dut.state[e] == ENTRY_FLIGHT && entry_watched[e] && entry_strobe[e]) ||
        hbm_lane == entry_byte[e]);

    h_pins :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_dut.pins[e] == PIN_W'(other_pins[e]) + PIN_W'(watch_pinned[e]) +
        PIN_W'(u_dut.release_valid && INDEX_W'(u_dut.release_entry) == INDEX_W'(e)));

    h_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        !u_dut.issue_request[e] || (u_dut.state[e] == ENTRY_WAIT &&
        !(u_dut.p1_valid && INDEX_W'(u_dut.p1_entry) == INDEX_W'(e))));
  end

  h_none :
  assert property (@(posedge clk) disable iff (!rst_n) any_watched || hbm_lane == queued);

  h_s1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(u_dut.s1_valid && u_dut.state[s1_entry] == ENTRY_FLIGHT) ||
      (u_dut.issue_read_data == u_dut.u_line_ram.words[s1_entry] &&
      u_dut.s1_line == u_dut.line[s1_entry]));

  h_s1_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_dut.s1_valid || (entry_out[s1_entry] && 32'(u_dut.s1_entry) < ENTRY_COUNT &&
      u_dut.s1_line == u_dut.line[s1_entry]));

  h_p1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_dut.p1_valid || (u_dut.state[INDEX_W'(u_dut.p1_entry)] == ENTRY_WAIT &&
      32'(u_dut.p1_entry) < ENTRY_COUNT &&
      u_dut.p1_onehot == (ENTRY_COUNT'(1) << u_dut.p1_entry) &&
      u_dut.p1_line == u_dut.line[INDEX_W'(u_dut.p1_entry)]));

  h_b0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_dut.b0_valid || (32'(u_dut.b0_entry) < ENTRY_COUNT && entry_out[INDEX_W'(u_dut.b0_entry)] &&
      u_dut.b0_resp == 2'b00 &&
      (!(u_dut.state[INDEX_W'(u_dut.b0_entry)] == ENTRY_FLIGHT &&
         entry_watched[INDEX_W'(u_dut.b0_entry)] && entry_strobe[INDEX_W'(u_dut.b0_entry)]) ||
       hbm_lane == entry_byte[INDEX_W'(u_dut.b0_entry)])));

  h_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_dut.release_valid || 32'(u_dut.release_entry) < ENTRY_COUNT);

  // Watched read
  h_read_age :
  assert property (@(posedge clk) disable iff (!rst_n) read_state != READ_WAIT || read_age <= 2'd1);

  h_read_state :
  assert property (@(posedge clk) disable iff (!rst_n) read_state <= READ_RESULT);

  h_expect :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(reading && !newer) || latest == expect_byte);

  h_newer_w1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(((read_state == READ_WAIT && read_age == 2'd1) || read_state == READ_COMPARE || compared)
      && !newer) || !w1_watched);

  h_newer_w2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((read_state == READ_COMPARE || compared) && !newer) || !w2_watched);

  h_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((read_state == READ_COMPARE || compared) && !newer) || queued == expect_byte);

  h_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_busy_watch == (read_state == READ_WAIT || read_state == READ_COMPARE ||
      read_state == READ_LOOKUP || read_state == READ_HBM));

  h_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(read_state == READ_HBM && !read_hit) || read_miss_watch);

  h_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(read_hit && (read_state == READ_LOOKUP || read_state == READ_HBM ||
      read_state == READ_DELIVER)) || (32'(read_entry) < ENTRY_COUNT &&
      entry_watched[read_entry] && (!read_full || u_dut.full[read_entry])));

  h_hit_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(read_hit && read_full && read_state == READ_HBM) || 1'b0);

  h_miss_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(!read_hit && (read_state == READ_LOOKUP || read_state == READ_HBM) && !newer) ||
      !any_watched_strobe);

  h_miss_sampled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(!read_hit && (read_state == READ_DELIVER || read_state == READ_RESULT) && !newer) ||
      sampled == expect_byte);

  h_hit_sampled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(read_hit && !read_full && read_state == READ_DELIVER && !newer &&
      !entry_strobe[read_entry]) || sampled == expect_byte);

  // The forward read of the release gives the entry's lane
  logic       forward_strobe_seen;
  logic [7:0] forward_byte_seen;

  always_ff @(posedge clk) begin
    if (watch_release) begin
      forward_strobe_seen <= entry_strobe[read_entry];
      forward_byte_seen   <= entry_byte[read_entry];
    end
  end

  h_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(read_hit && read_state == READ_RESULT) ||
      (forward_strobe[watch_lane] == forward_strobe_seen &&
       lane_of(
      forward_data, watch_lane
  ) == forward_byte_seen && (
      newer || (forward_strobe_seen ? forward_byte_seen == expect_byte : sampled == expect_byte))));

  // ---------------------------------------------------------------------------
  // Covers
  // ---------------------------------------------------------------------------

  logic written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= 1'b0;
    end else if (commit && issue_watched[commit_index]) begin
      written <= 1'b1;
    end
  end

  c_hit :
  cover property (@(posedge clk) rst_n && read_state == READ_RESULT && read_hit && !newer);

  c_miss_written :
  cover property (@(posedge clk) rst_n && read_state == READ_RESULT && !read_hit && written &&
      !newer);

  c_hit_hbm :
  cover property (@(posedge clk) rst_n && read_state == READ_RESULT && read_hit && !newer &&
      !forward_strobe_seen && written);

  c_dirty :
  cover property (@(posedge clk) rst_n && u_dut.state[0] == ENTRY_DIRTY);

  c_two_lines :
  cover property (@(posedge clk) rst_n && u_dut.state[0] != ENTRY_FREE &&
      u_dut.state[1] != ENTRY_FREE);

  c_write_held :
  cover property (@(posedge clk) rst_n && u_dut.p1_valid && u_dut.p1_blocked && read_busy_watch);

endmodule
