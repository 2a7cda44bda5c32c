// =============================================================================
// hd_mem_wq.sv: address-matched write queue and AXI write issue
// =============================================================================

// The queue holds at most one entry per line. A write to a line that has an
// entry merges into it under its strobes, so two writes to one line are never
// on AXI together. An entry that takes new data while its write is in flight
// becomes DIRTY and is written again, whole, after the response. Entries stay
// after their response while reads are pinned to them, because a pinned read
// merges the entry into its HBM data when that data is delivered.
module hd_mem_wq
  import hd_pkg::*;
  import hd_mem_pkg::*;
#(
    // A proof runs the queue at a few entries and read slots; indices keep
    // the package's widths
    parameter int ENTRY_COUNT = ENTRIES,
    parameter int SLOT_COUNT  = READ_SLOTS
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    // Accepted writes
    input  logic                                                      write_valid,
    input  hd_mem_write_t                                             write_req,
    output logic                                                      space_ok,
    // Write response tickets
    input  logic                                                      ticket_space,
    input  logic           [       TICKET_W-1:0]                      ticket_free_index,
    output logic                                                      ticket_write,
    output logic           [       TICKET_W-1:0]                      ticket_write_index,
    output hd_mem_client_e                                            ticket_client,
    output logic           [          TAG_W-1:0]                      ticket_tag,
    output logic           [        ENTRY_W-1:0]                      ticket_entry,
    output logic                                                      ticket_phase,
    output logic                                                      ticket_done,
    output logic           [        ENTRY_W-1:0]                      ticket_done_entry,
    output logic                                                      ticket_done_phase,
    output logic                                                      ticket_done_error,
    // Poisoned table
    output logic                                                      poison_load,
    output logic                                                      poison_insert,
    output logic           [HBM_LINE_ADDR_W-1:0]                      poison_insert_line,
    output logic           [     LINE_BYTES-1:0]                      poison_strobe,
    input  logic                                                      poison_room,
    input  logic           [       POISON_W-1:0]                      poison_insert_index,
    output logic                                                      poison_mark,
    output logic                                                      poison_wash,
    output logic                                                      poison_clear,
    output logic           [       POISON_W-1:0]                      poison_update_index,
    input  logic           [ POISON_ENTRIES-1:0]                      poison_valid,
    input  logic           [ POISON_ENTRIES-1:0][HBM_LINE_ADDR_W-1:0] poison_line,
    input  logic           [ POISON_ENTRIES-1:0][     LINE_BYTES-1:0] poison_lanes,
    // Entry views for the read compare
    output logic           [        ENTRY_COUNT-1:0]                      entry_match,
    output logic           [        ENTRY_COUNT-1:0][HBM_LINE_ADDR_W-1:0] entry_line,
    output logic           [        ENTRY_COUNT-1:0]                      entry_full,
    output logic           [        ENTRY_COUNT-1:0]                      entry_held,
    input  logic           [        ENTRY_COUNT-1:0]                      pin_add,
    input  logic                                                      pin_release,
    input  logic           [        ENTRY_W-1:0]                      pin_release_entry,
    // Reads at HBM, which hold back writes to their lines
    input  logic           [     SLOT_COUNT-1:0]                      read_busy,
    input  logic           [     SLOT_COUNT-1:0][HBM_LINE_ADDR_W-1:0] read_first,
    input  logic           [     SLOT_COUNT-1:0][                1:0] read_lines,
    input  logic           [     SLOT_COUNT-1:0][      MAX_LINES-1:0] read_miss,
    // Entry data for delivery, one cycle after the request
    input  logic                                                      forward_enable,
    input  logic           [        ENTRY_W-1:0]                      forward_entry,
    output logic           [         LINE_W-1:0]                      forward_data,
    output logic           [     LINE_BYTES-1:0]                      forward_strobe,
    // AXI write channels
    output logic                                                      aw_valid,
    input  logic                                                      aw_ready,
    output hd_mem_aw_t                                                aw,
    output logic                                                      w_valid,
    input  logic                                                      w_ready,
    output hd_mem_w_t                                                 w,
    input  logic                                                      b_valid,
    output logic                                                      b_ready,
    input  logic           [       HBM_ID_W-1:0]                      b_id,
    input  logic           [                1:0]                      b_resp,
    // Status
    output logic                                                      write_error,
    output logic           [          ENTRY_W:0]                      held_count
);

  localparam int INDEX_W = (ENTRY_COUNT > 1) ? $clog2(ENTRY_COUNT) : 1;
  localparam int ISSUE_DEPTH = 4;
  localparam int ZERO_GROUP = 4;
  localparam int ZERO_GROUPS = (BLOCK_W + ZERO_GROUP - 1) / ZERO_GROUP;
  localparam int ISSUE_CREDIT_W = $clog2(ISSUE_DEPTH + 1);
  localparam int FREE_COUNT_W = $clog2(ENTRY_COUNT + 1);
  localparam int AW_W = $bits(hd_mem_aw_t);
  localparam int W_W = $bits(hd_mem_w_t);

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------

  hd_mem_entry_e [       ENTRY_COUNT-1:0]                      state;
  hd_mem_entry_e [       ENTRY_COUNT-1:0]                      state_next;
  logic          [       ENTRY_COUNT-1:0][          PIN_W-1:0] pins;
  logic          [       ENTRY_COUNT-1:0]                      phase;
  logic          [       ENTRY_COUNT-1:0]                      full;
  logic          [       ENTRY_COUNT-1:0]                      poisoned;
  logic          [       ENTRY_COUNT-1:0][       POISON_W-1:0] poison_index;
  logic          [       ENTRY_COUNT-1:0][HBM_LINE_ADDR_W-1:0] line;

  logic          [       ENTRY_COUNT-1:0]                      entry_free;
  logic          [       ENTRY_COUNT-1:0]                      freeing;
  logic          [       ENTRY_COUNT-1:0]                      merge_now;
  logic          [       ENTRY_COUNT-1:0]                      alloc_now;
  logic          [       ENTRY_COUNT-1:0]                      issue_now;
  logic          [       ENTRY_COUNT-1:0]                      response_now;
  logic          [       ENTRY_COUNT-1:0]                      release_now;

  // ---------------------------------------------------------------------------
  // Write pipeline: W1 compares, W2 commits
  // ---------------------------------------------------------------------------

  logic                                                    w1_valid;
  hd_mem_write_t                                           w1;
  logic          [       ENTRY_COUNT-1:0]                      w1_cam_hit;
  logic                                                    w1_same_as_w2;
  logic          [       INDEX_W-1:0]                      w1_free_index;

  // The space check at accept leaves a free entry for every allocation
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                    w1_free_found;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [POISON_ENTRIES-1:0]                      w1_poison_vector;
  logic          [      POISON_W-1:0]                      w1_poison_index;
  logic                                                    w1_poison_hit;

  logic                                                    w2_valid;
  logic                                                    w2_new;
  hd_mem_write_t                                           w2;
  logic          [      TICKET_W-1:0]                      w2_ticket;
  logic                                                    w2_hit;
  logic          [       ENTRY_COUNT-1:0]                      w2_hit_onehot;
  logic          [       INDEX_W-1:0]                      w2_alloc;
  logic                                                    w2_full;
  logic                                                    w2_poison_hit;
  logic          [      POISON_W-1:0]                      w2_poison_index;
  logic          [       ENTRY_COUNT-1:0]                      w2_alloc_onehot;
  logic          [       ENTRY_COUNT-1:0]                      w2_target_onehot;
  logic          [       INDEX_W-1:0]                      w2_hit_index;
  logic          [       INDEX_W-1:0]                      w2_target;
  logic                                                    w2_target_phase;
  logic                                                    w2_target_issue;
  logic                                                    w2_target_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w1_valid <= 1'b0;
    end else begin
      w1_valid <= write_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      w1 <= write_req;
    end
  end

  // Line compare against every entry and against the write in W2
  for (genvar e = 0; e < ENTRY_COUNT; e++) begin : g_write_cam
    assign w1_cam_hit[e] = entry_match[e] && (line[e] == w1.line);
  end

  assign w1_same_as_w2 = w2_valid && (w2.line == w1.line);

  hd_prio_enc #(
      .N(ENTRY_COUNT)
  ) u_free_pick (
      .request(entry_free & ~w2_alloc_onehot),
      .index  (w1_free_index),
      .found  (w1_free_found)
  );

  for (genvar p = 0; p < POISON_ENTRIES; p++) begin : g_write_poison
    assign w1_poison_vector[p] = poison_valid[p] && (poison_line[p] == w1.line);
  end

  hd_prio_enc #(
      .N(POISON_ENTRIES)
  ) u_poison_pick (
      .request(w1_poison_vector),
      .index  (w1_poison_index),
      .found  (w1_poison_hit)
  );

  // The hit vector and the new-entry flag are registered already qualified by
  // the valid, so that merge_now decodes straight from registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w2_valid      <= 1'b0;
      w2_new        <= 1'b0;
      w2_hit_onehot <= '0;
    end else begin
      w2_valid      <= w1_valid;
      w2_new        <= w1_valid && !w1_same_as_w2 && !(|w1_cam_hit);
      w2_hit_onehot <= (w1_same_as_w2 ? w2_target_onehot : w1_cam_hit) & {ENTRY_COUNT{w1_valid}};
    end
  end

  always_ff @(posedge clk) begin
    if (w1_valid) begin
      w2              <= w1;
      w2_ticket       <= ticket_free_index;
      w2_hit          <= w1_same_as_w2 || (|w1_cam_hit);
      w2_alloc        <= w1_free_index;
      w2_full         <= &w1.strobe;
      w2_poison_hit   <= w1_poison_hit;
      w2_poison_index <= w1_poison_index;
    end
  end

  // Target entry of the write in W2
  always_comb begin
    w2_alloc_onehot = '0;
    w2_hit_index    = '0;
    if (w2_new) begin
      w2_alloc_onehot[w2_alloc] = 1'b1;
    end
    for (int e = 0; e < ENTRY_COUNT; e++) begin
      if (w2_hit_onehot[e]) begin
        w2_hit_index = w2_hit_index | INDEX_W'(e);
      end
    end
  end

  assign w2_target_onehot   = w2_hit_onehot | w2_alloc_onehot;
  assign w2_target          = w2_hit ? w2_hit_index : w2_alloc;
  assign merge_now          = w2_target_onehot;
  assign alloc_now          = w2_alloc_onehot;

  assign w2_target_phase    = |(phase & w2_target_onehot);
  assign w2_target_issue    = |(issue_now & w2_target_onehot);
  assign w2_target_held     = |(entry_held & w2_target_onehot);

  // A write merged in the cycle its entry issues belongs to the next write
  assign ticket_write       = w2_valid;
  assign ticket_write_index = w2_ticket;
  assign ticket_client      = w2.client;
  assign ticket_tag         = w2.tag;
  assign ticket_entry       = ENTRY_W'(w2_target);
  assign ticket_phase       = w2_target_phase ^ w2_target_issue;

  // ---------------------------------------------------------------------------
  // Line RAM: data and strobes, port A for issue, port B for delivery
  // ---------------------------------------------------------------------------

  logic [LINE_RAM_W-1:0] ram_write_data;
  logic [LINE_RAM_W-1:0] ram_write_mask;
  logic [    LINE_W-1:0] byte_mask;
  logic [LINE_RAM_W-1:0] issue_read_data;
  logic [LINE_RAM_W-1:0] forward_read_data;

  for (genvar b = 0; b < LINE_BYTES; b++) begin : g_byte_mask
    assign byte_mask[8*b+:8] = {8{w2.strobe[b]}};
  end

  // A new entry takes its strobes whole, a merge sets the new ones
  assign ram_write_data = {(w2_hit ? {LINE_BYTES{1'b1}} : w2.strobe), w2.data};
  assign ram_write_mask = {(w2_hit ? w2.strobe : {LINE_BYTES{1'b1}}), byte_mask};

  logic               issue_fire;
  logic [ENTRY_COUNT-1:0] issue_onehot;
  logic [INDEX_W-1:0] issue_index;

  hd_mem_line_ram #(
      .WIDTH(LINE_RAM_W),
      .DEPTH(ENTRY_COUNT)
  ) u_line_ram (
      .clk           (clk),
      .write_enable  (w2_valid),
      .write_address (w2_target),
      .write_data    (ram_write_data),
      .write_mask    (ram_write_mask),
      .read_enable_a (issue_fire),
      .read_address_a(issue_index),
      .read_data_a   (issue_read_data),
      .read_enable_b (forward_enable),
      .read_address_b(INDEX_W'(forward_entry)),
      .read_data_b   (forward_read_data)
  );

  assign forward_data   = forward_read_data[LINE_W-1:0];
  assign forward_strobe = forward_read_data[LINE_RAM_W-1:LINE_W];

  // ---------------------------------------------------------------------------
  // Write response: B0 registers it, the next cycle applies it
  // ---------------------------------------------------------------------------

  logic                b0_valid;

  // The ID's top bit is zero on writes; OKAY and EXOKAY both succeed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HBM_ID_W-1:0] b0_id;
  logic [         1:0] b0_resp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ INDEX_W-1:0] b0_entry;
  logic                b0_ok;
  logic                b0_flight;
  logic                b0_merge;
  logic                b0_poisoned;
  logic                b0_settles;
  logic                b0_hold;
  logic [LINE_BYTES-1:0] b0_strobe;
  logic [POISON_ENTRIES-1:0] poison_left;
  logic                b0_left;

  assign b_ready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b0_valid <= 1'b0;
    end else begin
      b0_valid <= b_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid) begin
      b0_id   <= b_id;
      b0_resp <= b_resp;
    end
  end

  assign b0_entry = b0_id[INDEX_W-1:0];
  assign b0_ok = !b0_resp[1];
  assign b0_flight = state[b0_entry] == ENTRY_FLIGHT;
  // Compare the target index, because a 128-way pick from merge_now is too
  // slow ahead of the poisoned table
  assign b0_merge = w2_valid && (w2_target == b0_entry);
  assign b0_poisoned = poisoned[b0_entry];

  // A failure settles when no newer data will rewrite the line
  assign b0_settles = b0_valid && !b0_ok && b0_flight && !b0_merge && !b0_poisoned;
  assign b0_hold = b0_settles && !poison_room;

  // A write to a poisoned line that succeeds clears only the lanes it
  // carried, because the lanes of the failed write it did not carry still
  // hold lost bytes in HBM. A failure adds its lanes.
  for (genvar p = 0; p < POISON_ENTRIES; p++) begin : g_poison_left
    assign poison_left[p] = |(poison_lanes[p] & ~b0_strobe);
  end

  assign b0_left = poison_left[poison_index[b0_entry]];

  assign poison_load = b0_valid && !b0_ok;
  assign poison_insert = b0_settles && poison_room;
  assign poison_insert_line = line[b0_entry];
  assign poison_strobe = b0_strobe;
  assign poison_mark = b0_valid && !b0_ok && b0_poisoned;
  assign poison_wash = b0_valid && b0_ok && b0_poisoned;
  assign poison_clear = poison_wash && !b0_left;
  assign poison_update_index = poison_index[b0_entry];

  assign ticket_done = b0_valid;
  assign ticket_done_entry = ENTRY_W'(b0_entry);
  assign ticket_done_phase = !phase[b0_entry];
  assign ticket_done_error = !b0_ok;

  assign write_error = b0_valid && !b0_ok;

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  // A pin release is registered before it reaches the pin counts, because it
  // comes late from the read data path. The entry stays pinned one cycle
  // longer, which only delays its freeing.
  logic               release_valid;
  logic [INDEX_W-1:0] release_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_valid <= 1'b0;
    end else begin
      release_valid <= pin_release;
    end
  end

  always_ff @(posedge clk) begin
    release_entry <= INDEX_W'(pin_release_entry);
  end

  always_comb begin
    response_now = '0;
    release_now  = '0;
    if (b0_valid) begin
      response_now[b0_entry] = 1'b1;
    end
    if (release_valid) begin
      release_now[release_entry] = 1'b1;
    end
  end

  for (genvar e = 0; e < ENTRY_COUNT; e++) begin : g_entry
    assign entry_free[e] = state[e] == ENTRY_FREE;
    assign entry_held[e] = state[e] == ENTRY_HELD;
    assign freeing[e] = (state[e] == ENTRY_CLEAN) && (pins[e] == '0) && !merge_now[e];
    assign entry_match[e] = !entry_free[e] && !freeing[e];
    assign entry_full[e] = full[e];
    assign entry_line[e] = line[e];

    always_comb begin
      state_next[e] = state[e];
      case (state[e])
        ENTRY_FREE: begin
          if (alloc_now[e]) begin
            state_next[e] = ENTRY_WAIT;
          end
        end
        ENTRY_WAIT: begin
          if (issue_now[e]) begin
            state_next[e] = merge_now[e] ? ENTRY_DIRTY : ENTRY_FLIGHT;
          end
        end
        ENTRY_FLIGHT: begin
          if (response_now[e]) begin
            if (merge_now[e]) begin
              state_next[e] = ENTRY_WAIT;
            end else begin
              state_next[e] = b0_hold ? ENTRY_HELD : ENTRY_CLEAN;
            end
          end else if (merge_now[e]) begin
            state_next[e] = ENTRY_DIRTY;
          end
        end
        ENTRY_DIRTY: begin
          if (response_now[e]) begin
            state_next[e] = ENTRY_WAIT;
          end
        end
        ENTRY_CLEAN: begin
          if (merge_now[e]) begin
            state_next[e] = ENTRY_WAIT;
          end else if (freeing[e]) begin
            state_next[e] = ENTRY_FREE;
          end
        end
        ENTRY_HELD: begin
          if (merge_now[e]) begin
            state_next[e] = ENTRY_WAIT;
          end
        end
        default: state_next[e] = ENTRY_FREE;
      endcase
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state[e] <= ENTRY_FREE;
      end else begin
        state[e] <= state_next[e];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pins[e]     <= '0;
        phase[e]    <= 1'b0;
        poisoned[e] <= 1'b0;
      end else begin
        pins[e] <= pins[e] + PIN_W'(pin_add[e]) - PIN_W'(release_now[e]);
        if (issue_now[e]) begin
          phase[e] <= !phase[e];
        end
        if (alloc_now[e]) begin
          poisoned[e] <= w2_poison_hit;
        end else if (response_now[e] && poison_insert) begin
          poisoned[e] <= 1'b1;
        end else if (response_now[e] && poison_clear) begin
          poisoned[e] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_now[e]) begin
        line[e]         <= w2.line;
        poison_index[e] <= w2_poison_index;
      end else if (response_now[e] && poison_insert) begin
        poison_index[e] <= poison_insert_index;
      end
      if (merge_now[e]) begin
        full[e] <= w2_full || (w2_hit && full[e]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Space for accepted writes
  // ---------------------------------------------------------------------------

  // The count lags the accept pipeline by WRITE_SLACK writes at most
  logic [FREE_COUNT_W-1:0] free_count;
  logic                    entry_space;

  always_comb begin
    free_count = '0;
    for (int e = 0; e < ENTRY_COUNT; e++) begin
      free_count = free_count + FREE_COUNT_W'(entry_free[e]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_space <= 1'b1;
    end else begin
      entry_space <= free_count >= FREE_COUNT_W'(WRITE_SLACK);
    end
  end

  assign space_ok = entry_space && ticket_space;

  // Entries that hold a failed line
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_count <= '0;
    end else begin
      held_count <= held_count + (ENTRY_W + 1)'(b0_hold) - (ENTRY_W + 1)'(w2_valid && w2_target_held);
    end
  end

  // ---------------------------------------------------------------------------
  // Issue: P0 picks a waiting entry, P1 issues it unless a read of its line is
  // still at HBM, S1 fills AW and W
  // ---------------------------------------------------------------------------

  // A read at HBM could be served after the write, and a failed write leaves
  // the line undefined, so the write waits for the read's data to return.
  // The entry then stays WAIT and is picked again later.

  logic       [                ENTRY_COUNT-1:0] issue_request;
  logic                                     issue_room;
  logic       [         ISSUE_CREDIT_W-1:0] aw_credit;
  logic       [         ISSUE_CREDIT_W-1:0] w_credit;
  logic                                     p0_found;
  logic                                     p0_fire;
  logic       [                ENTRY_COUNT-1:0] p0_onehot;
  logic       [                INDEX_W-1:0] p0_index;
  logic       [        HBM_LINE_ADDR_W-1:0] p0_line;
  logic                                     p1_valid;
  logic       [                ENTRY_COUNT-1:0] p1_onehot;
  logic       [                INDEX_W-1:0] p1_entry;
  logic       [        HBM_LINE_ADDR_W-1:0] p1_line;
  logic       [            ZERO_GROUPS-1:0] p0_block_zero;
  logic       [            ZERO_GROUPS-1:0] p1_block_zero;
  logic       [                BLOCK_W-1:0] p1_borrow;
  logic       [                BLOCK_W-1:0] p1_prev_block;
  logic       [             SLOT_COUNT-1:0] p1_conflict;
  logic                                     p1_blocked;
  logic                                     s1_valid;
  logic       [                INDEX_W-1:0] s1_entry;
  logic       [        HBM_LINE_ADDR_W-1:0] s1_line;
  hd_mem_aw_t                               aw_push;
  hd_mem_w_t                                w_push;
  logic                                     aw_fire;
  logic                                     w_fire;

  // Count outputs of the FIFOs are not needed, the credits are
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [$clog2(ISSUE_DEPTH + 1)-1:0] aw_count;
  logic       [$clog2(ISSUE_DEPTH + 1)-1:0] w_count;
  logic                                     aw_in_ready;
  logic                                     w_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign issue_room = (aw_credit != '0) && (w_credit != '0);

  // The requests are registered from the next state, less the entry that
  // moves into P1, so the arbiter starts from registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_request <= '0;
    end else begin
      for (int e = 0; e < ENTRY_COUNT; e++) begin
        issue_request[e] <= (state_next[e] == ENTRY_WAIT) && !(p0_fire && p0_onehot[e]);
      end
    end
  end

  // The line of the winner comes out of the arbiter with it
  hd_mem_pick #(
      .N    (ENTRY_COUNT),
      .WIDTH(HBM_LINE_ADDR_W)
  ) u_issue_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (issue_request),
      .request_data(line),
      .advance     (p0_fire),
      .grant       (p0_onehot),
      .grant_index (p0_index),
      .grant_valid (p0_found),
      .grant_data  (p0_line)
  );

  assign p0_fire = p0_found && issue_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid  <= 1'b0;
      p1_onehot <= '0;
      s1_valid  <= 1'b0;
    end else begin
      p1_valid  <= p0_fire;
      p1_onehot <= p0_onehot & {ENTRY_COUNT{p0_fire}};
      s1_valid  <= issue_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (p0_fire) begin
      p1_entry      <= p0_index;
      p1_line       <= p0_line;
      p1_block_zero <= p0_block_zero;
    end
    if (issue_fire) begin
      s1_entry <= p1_entry;
      s1_line  <= p1_line;
    end
  end

  // The block decrement for the wrapping reads is split over P0 and P1. P0
  // registers which groups of four block bits are zero, and P1 takes the
  // borrow from them, so neither stage holds a whole decrement.
  for (genvar g = 0; g < ZERO_GROUPS; g++) begin : g_block_zero
    localparam int LOW = LINE_INDEX_W + g * ZERO_GROUP;
    localparam int HIGH = (LOW + ZERO_GROUP < HBM_LINE_ADDR_W) ? LOW + ZERO_GROUP : HBM_LINE_ADDR_W;

    assign p0_block_zero[g] = p0_line[HIGH-1:LOW] == '0;
  end

  always_comb begin
    for (int i = 0; i < BLOCK_W; i++) begin
      p1_borrow[i] = 1'b1;
      for (int g = 0; g < i / ZERO_GROUP; g++) begin
        p1_borrow[i] = p1_borrow[i] && p1_block_zero[g];
      end
      for (int j = (i / ZERO_GROUP) * ZERO_GROUP; j < i; j++) begin
        p1_borrow[i] = p1_borrow[i] && !p1_line[LINE_INDEX_W+j];
      end
    end
  end

  assign p1_prev_block = p1_line[HBM_LINE_ADDR_W-1:LINE_INDEX_W] ^ p1_borrow;

  for (genvar s = 0; s < SLOT_COUNT; s++) begin : g_read_conflict
    logic [LINE_INDEX_W-1:0] index;

    assign index = line_offset(p1_line[LINE_INDEX_W-1:0], read_first[s][LINE_INDEX_W-1:0]);
    assign p1_conflict[s] = read_busy[s] && read_miss[s][index] && read_covers(
        p1_line, p1_prev_block, read_first[s], read_lines[s]
    );
  end

  assign p1_blocked      = |p1_conflict;
  assign issue_fire      = p1_valid && !p1_blocked;
  assign issue_index     = p1_entry;
  assign issue_onehot    = p1_onehot & {ENTRY_COUNT{issue_fire}};
  assign issue_now       = issue_onehot;

  assign aw_push.id      = HBM_ID_W'(s1_entry);
  assign aw_push.address = {s1_line, 6'd0};
  assign w_push.data     = issue_read_data[LINE_W-1:0];
  assign w_push.strobe   = issue_read_data[LINE_RAM_W-1:LINE_W];

  // Strobes of each entry's write at AXI, read back at its response
  hd_ram_array #(
      .WIDTH      (LINE_BYTES),
      .DEPTH      (ENTRY_COUNT),
      .MASK_WIDTH (1),
      .SINGLE_PORT(1'b0)
  ) u_sent_strobe (
      .clk          (clk),
      .write_enable (s1_valid),
      .write_address(s1_entry),
      .write_data   (issue_read_data[LINE_RAM_W-1:LINE_W]),
      .write_mask   (1'b1),
      .read_enable  (b_valid),
      .read_address (b_id[INDEX_W-1:0]),
      .read_data    (b0_strobe)
  );

  assign aw_fire         = aw_valid && aw_ready;
  assign w_fire          = w_valid && w_ready;

  // Places in the AW and W FIFOs not yet promised to an issue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_credit <= ISSUE_CREDIT_W'(ISSUE_DEPTH);
      w_credit  <= ISSUE_CREDIT_W'(ISSUE_DEPTH);
    end else begin
      aw_credit <= aw_credit - ISSUE_CREDIT_W'(p0_fire) + ISSUE_CREDIT_W'(aw_fire) +
          ISSUE_CREDIT_W'(p1_valid && p1_blocked);
      w_credit <= w_credit - ISSUE_CREDIT_W'(p0_fire) + ISSUE_CREDIT_W'(w_fire) +
          ISSUE_CREDIT_W'(p1_valid && p1_blocked);
    end
  end

  logic aw_out_valid;
  logic w_out_valid;

  hd_fifo #(
      .WIDTH(AW_W),
      .DEPTH(ISSUE_DEPTH)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s1_valid),
      .in_ready (aw_in_ready),
      .in_data  (aw_push),
      .out_valid(aw_out_valid),
      .out_ready(aw_ready && rst_n),
      .out_data (aw),
      .count    (aw_count)
  );

  hd_fifo #(
      .WIDTH(W_W),
      .DEPTH(ISSUE_DEPTH)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s1_valid),
      .in_ready (w_in_ready),
      .in_data  (w_push),
      .out_valid(w_out_valid),
      .out_ready(w_ready && rst_n),
      .out_data (w),
      .count    (w_count)
  );

  assign aw_valid = aw_out_valid && rst_n;
  assign w_valid  = w_out_valid && rst_n;

endmodule
