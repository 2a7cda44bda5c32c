// =============================================================================
// hd_mem_rd.sv: read slots, AXI read issue, read buffer and delivery
// =============================================================================

// A read holds a slot of four buffer lines from its accept until its last
// line is delivered, so read data is always accepted and a stalled client
// never holds up AXI. The slot index is the AXI ID's tag, and the ID's source
// field tells the two pools apart. Delivery picks a finished slot whose
// client has room for all of its lines, then sends one line per cycle; a line
// that hit the write queue reads its entry and merges it over the HBM data.
module hd_mem_rd
  import hd_pkg::*;
  import hd_mem_pkg::*;
(
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    // Slot allocation at accept
    output logic           [          POOLS-1:0]                      pool_free,
    input  logic                                                      accept,
    input  logic                                                      accept_pool,
    output logic           [    READ_SLOT_W-1:0]                      accept_slot,
    input  logic           [HBM_LINE_ADDR_W-1:0]                      accept_line,
    input  logic           [                1:0]                      accept_lines,
    // Reads whose data is not all back from HBM
    output logic           [     READ_SLOTS-1:0]                      hbm_busy,
    output logic           [     READ_SLOTS-1:0][HBM_LINE_ADDR_W-1:0] hbm_first,
    output logic           [     READ_SLOTS-1:0][                1:0] hbm_lines,
    output logic           [     READ_SLOTS-1:0][      MAX_LINES-1:0] hbm_miss,
    // Compare outcome
    input  logic                                                      lookup_valid,
    input  hd_mem_lookup_t                                            lookup,
    // AXI read channels
    output logic                                                      ar_valid,
    input  logic                                                      ar_ready,
    output logic           [       HBM_ID_W-1:0]                      ar_id,
    output logic           [     HBM_ADDR_W-1:0]                      ar_address,
    output logic           [                7:0]                      ar_length,
    input  logic                                                      r_valid,
    output logic                                                      r_ready,
    input  logic           [       HBM_ID_W-1:0]                      r_id,
    input  logic           [         LINE_W-1:0]                      r_data,
    input  logic           [                1:0]                      r_resp,
    input  logic                                                      r_last,
    // Write queue entries of hit lines
    output logic                                                      pin_release,
    output logic           [        ENTRY_W-1:0]                      pin_release_entry,
    input  logic           [         LINE_W-1:0]                      forward_data,
    input  logic           [     LINE_BYTES-1:0]                      forward_strobe,
    // Delivery towards the client ports
    input  logic           [        CLIENTS-1:0]                      credit_return,
    output logic                                                      push_valid,
    output hd_mem_client_e                                            push_client,
    output hd_mem_rsp_t                                               push_rsp,
    // Status
    output logic                                                      read_error,
    output logic                                                      read_poisoned,
    output logic                                                      read_issue,
    output logic           [  OUTSTANDING_W-1:0]                      outstanding
);

  localparam int AR_W = $bits(hd_mem_ar_t);
  localparam int BUFFER_ADDRESS_W = $clog2(BUFFER_LINES);

  typedef struct packed {
    hd_mem_client_e                    client;
    logic [TAG_W-1:0]                  tag;
    logic [1:0]                        lines;
    logic [MAX_LINES-1:0]              hit;
    logic [MAX_LINES-1:0][ENTRY_W-1:0] entry;
    logic                              need_hbm;
    logic                              error;
    logic                              poisoned;
  } slot_info_t;

  localparam int SLOT_INFO_W = $bits(slot_info_t);

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------

  logic           [READ_SLOTS-1:0]                                slot_free;
  logic           [READ_SLOTS-1:0]                                slot_done;
  hd_mem_client_e [READ_SLOTS-1:0]                                slot_client;
  logic           [READ_SLOTS-1:0][       TAG_W-1:0]              slot_tag;
  logic           [READ_SLOTS-1:0][             1:0]              slot_lines;
  logic           [READ_SLOTS-1:0][   MAX_LINES-1:0]              slot_hit;
  logic           [READ_SLOTS-1:0][   MAX_LINES-1:0][ENTRY_W-1:0] slot_entry;
  logic           [READ_SLOTS-1:0]                                slot_need_hbm;
  logic           [READ_SLOTS-1:0]                                slot_error;
  logic           [READ_SLOTS-1:0]                                slot_poisoned;
  logic           [READ_SLOTS-1:0][LINE_INDEX_W-1:0]              slot_beat;

  logic           [     POOLS-1:0][ POOL_SLOT_W-1:0]              pool_index;
  logic           [READ_SLOTS-1:0]                                accept_onehot;
  logic           [READ_SLOTS-1:0]                                lookup_onehot;
  logic           [READ_SLOTS-1:0]                                beat_onehot;
  logic           [READ_SLOTS-1:0]                                retire_onehot;

  for (genvar p = 0; p < POOLS; p++) begin : g_pool
    hd_prio_enc #(
        .N(POOL_SLOTS)
    ) u_free_pick (
        .request(slot_free[p*POOL_SLOTS+:POOL_SLOTS]),
        .index  (pool_index[p]),
        .found  (pool_free[p])
    );
  end

  assign accept_slot = {accept_pool, pool_index[accept_pool]};

  // ---------------------------------------------------------------------------
  // Lines of each read from one cycle after its accept
  // ---------------------------------------------------------------------------

  // A write accepted after the read reaches the issue check at least three
  // cycles later, so it always sees the read here.
  logic                       recorded_valid;
  logic [    READ_SLOT_W-1:0] recorded_slot;
  logic [HBM_LINE_ADDR_W-1:0] recorded_line;
  logic [                1:0] recorded_lines;
  logic [     READ_SLOTS-1:0] record_onehot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recorded_valid <= 1'b0;
    end else begin
      recorded_valid <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      recorded_slot  <= accept_slot;
      recorded_line  <= accept_line;
      recorded_lines <= accept_lines;
    end
  end

  always_comb begin
    record_onehot = '0;
    if (recorded_valid) begin
      record_onehot[recorded_slot] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // AXI read issue
  // ---------------------------------------------------------------------------

  hd_mem_ar_t                            ar_push;
  hd_mem_ar_t                            ar_head;
  logic                                  ar_out_valid;
  logic                                  ar_fire;

  // Every read holds a slot, so the FIFO of READ_SLOTS places never fills
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  ar_in_ready;
  logic       [$clog2(READ_SLOTS+1)-1:0] ar_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ar_push.source = source_of(lookup.client);
  assign ar_push.slot = lookup.slot;
  assign ar_push.line = lookup.line;
  assign ar_push.lines_minus_one = lookup.lines_minus_one;

  hd_fifo_ram #(
      .WIDTH(AR_W),
      .DEPTH(READ_SLOTS)
  ) u_ar_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lookup_valid && lookup.need_hbm),
      .in_ready (ar_in_ready),
      .in_data  (ar_push),
      .out_valid(ar_out_valid),
      .out_ready(ar_ready && rst_n),
      .out_data (ar_head),
      .count    (ar_count)
  );

  assign ar_valid   = ar_out_valid && rst_n;
  assign ar_id      = {ar_head.source, ar_head.slot[POOL_SLOT_W-1:0]};
  assign ar_address = {ar_head.line, 6'd0};
  assign ar_length  = 8'(ar_head.lines_minus_one);
  assign ar_fire    = ar_valid && ar_ready;
  assign read_issue = ar_fire;

  // ---------------------------------------------------------------------------
  // AXI read data: registered, then written to the slot's buffer lines
  // ---------------------------------------------------------------------------

  logic                    rb_valid;
  logic [      LINE_W-1:0] rb_data;

  // OKAY and EXOKAY both succeed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [             1:0] rb_resp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    rb_last;
  logic [ READ_SLOT_W-1:0] rb_slot;
  logic [LINE_INDEX_W-1:0] rb_beat;
  logic [ READ_SLOT_W-1:0] r_slot;
  logic [LINE_INDEX_W-1:0] r_beat;

  assign r_ready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rb_valid <= 1'b0;
    end else begin
      rb_valid <= r_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid) begin
      rb_slot <= r_slot;
      rb_beat <= r_beat;
      rb_data <= r_data;
      rb_resp <= r_resp;
      rb_last <= r_last;
    end
  end

  // The beat count is read ahead of the data register; a beat right behind
  // one of its own read takes the count that this cycle writes
  assign r_slot = {r_id[HBM_ID_W-1-:2] != MSRC_CONTEXT, r_id[POOL_SLOT_W-1:0]};
  assign r_beat = (rb_valid && (rb_slot == r_slot)) ? rb_beat + 1'b1 : slot_beat[r_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(ar_fire) - OUTSTANDING_W'(rb_valid && rb_last);
    end
  end

  // ---------------------------------------------------------------------------
  // Slot bookkeeping
  // ---------------------------------------------------------------------------

  always_comb begin
    accept_onehot = '0;
    lookup_onehot = '0;
    beat_onehot   = '0;
    if (accept) begin
      accept_onehot[accept_slot] = 1'b1;
    end
    if (lookup_valid) begin
      lookup_onehot[lookup.slot] = 1'b1;
    end
    if (rb_valid) begin
      beat_onehot[rb_slot] = 1'b1;
    end
  end

  logic                   pick_valid;
  logic                   d0_take;
  logic [ READ_SLOTS-1:0] pick_onehot;
  logic [READ_SLOT_W-1:0] pick_index;

  for (genvar s = 0; s < READ_SLOTS; s++) begin : g_slot
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        hbm_busy[s] <= 1'b0;
      end else if (record_onehot[s]) begin
        hbm_busy[s] <= 1'b1;
      end else if (lookup_onehot[s] && !lookup.need_hbm) begin
        hbm_busy[s] <= 1'b0;
      end else if (beat_onehot[s] && rb_last) begin
        hbm_busy[s] <= 1'b0;
      end
    end

    // Lines that hit the queue are merged over whatever HBM returns, so only
    // the missed lines hold back a write
    always_ff @(posedge clk) begin
      if (record_onehot[s]) begin
        hbm_first[s] <= recorded_line;
        hbm_lines[s] <= recorded_lines;
        hbm_miss[s]  <= '1;
      end else if (lookup_onehot[s]) begin
        hbm_miss[s] <= ~lookup.hit;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_free[s] <= 1'b1;
        slot_done[s] <= 1'b0;
      end else begin
        if (accept_onehot[s]) begin
          slot_free[s] <= 1'b0;
        end else if (retire_onehot[s]) begin
          slot_free[s] <= 1'b1;
        end
        if (lookup_onehot[s]) begin
          slot_done[s] <= !lookup.need_hbm;
        end else if (beat_onehot[s] && rb_last) begin
          slot_done[s] <= 1'b1;
        end else if (pick_onehot[s] && d0_take) begin
          slot_done[s] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (lookup_onehot[s]) begin
        slot_client[s]   <= lookup.client;
        slot_tag[s]      <= lookup.tag;
        slot_lines[s]    <= lookup.lines_minus_one;
        slot_hit[s]      <= lookup.hit;
        slot_entry[s]    <= lookup.entry;
        slot_need_hbm[s] <= lookup.need_hbm;
        slot_error[s]    <= lookup.poisoned;
        slot_poisoned[s] <= lookup.poisoned;
        slot_beat[s]     <= '0;
      end else if (beat_onehot[s]) begin
        slot_beat[s] <= slot_beat[s] + 1'b1;
        if (rb_resp[1]) begin
          slot_error[s] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read buffer
  // ---------------------------------------------------------------------------

  logic [BUFFER_ADDRESS_W-1:0] buffer_read_address;
  logic                        buffer_read;
  logic [          LINE_W-1:0] buffer_data;

  hd_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(BUFFER_LINES)
  ) u_buffer (
      .clk          (clk),
      .write_enable (rb_valid),
      .write_address({rb_slot, rb_beat}),
      .write_data   (rb_data),
      .read_enable  (buffer_read),
      .read_address (buffer_read_address),
      .read_data    (buffer_data)
  );

  // ---------------------------------------------------------------------------
  // Delivery: D0 sends a line of the current slot, D1 merges it
  // ---------------------------------------------------------------------------

  logic           [     CLIENTS-1:0][READ_CREDIT_W-1:0] credit;
  logic           [  READ_SLOTS-1:0]                    pick_request;
  slot_info_t     [  READ_SLOTS-1:0]                    slot_info;
  slot_info_t                                           pick_info;

  logic                                                 d0_valid;
  logic           [ READ_SLOT_W-1:0]                    d0_slot;
  hd_mem_client_e                                       d0_client;
  logic           [       TAG_W-1:0]                    d0_tag;
  logic           [             1:0]                    d0_lines;
  logic           [   MAX_LINES-1:0]                    d0_hit;
  logic           [   MAX_LINES-1:0][      ENTRY_W-1:0] d0_entry;
  logic                                                 d0_need_hbm;
  logic                                                 d0_error;
  logic                                                 d0_poisoned;
  logic           [LINE_INDEX_W-1:0]                    d0_index;
  logic           [LINE_INDEX_W-1:0]                    d0_buffer_index;
  logic                                                 d0_last;

  // The slot picked last cycle takes its credits now, and the pick of this
  // cycle already counts them, which keeps the arbiter out of the credit path
  logic                                                 d0_fresh;
  logic           [     CLIENTS-1:0][READ_CREDIT_W-1:0] take;
  logic           [     CLIENTS-1:0][READ_CREDIT_W-1:0] available;

  // Each slot keeps, from the credits of the next cycle, whether its client
  // will have room for its lines and for its lines after a take of one to
  // four more. The pick of this cycle then selects among them on the next,
  // so the room check ahead of the arbiter is a register and a select, and
  // nothing after the arbiter feeds it. Codes past the last client never
  // have room.
  localparam int TAKES = MAX_LINES + 1;
  localparam int ABOVE_W = MAX_LINES + TAKES - 1;

  logic [CLIENT_CODES-1:0][ABOVE_W-1:0] above_next;
  logic [  READ_SLOTS-1:0][  TAKES-1:0] slot_room;
  logic [  READ_SLOTS-1:0]              slot_fits;

  assign above_next[CLIENT_CODES-1:CLIENTS] = '0;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_above
    logic [READ_CREDIT_W-1:0] credit_next;

    assign credit_next = available[c] + READ_CREDIT_W'(credit_return[c]);

    for (genvar m = 0; m < ABOVE_W; m++) begin : g_threshold
      assign above_next[c][m] = int'(credit_next) > m;
    end
  end

  for (genvar s = 0; s < READ_SLOTS; s++) begin : g_room
    hd_mem_client_e       client_next;
    logic           [1:0] lines_next;

    assign client_next = lookup_onehot[s] ? lookup.client : slot_client[s];
    assign lines_next  = lookup_onehot[s] ? lookup.lines_minus_one : slot_lines[s];

    always_ff @(posedge clk) begin
      for (int extra = 0; extra < TAKES; extra++) begin
        slot_room[s][extra] <= above_next[client_next][int'(lines_next)+extra];
      end
    end

    assign slot_fits[s] = (d0_fresh && d0_client == slot_client[s]) ?
        slot_room[s][3'(d0_lines)+3'd1] : slot_room[s][0];
  end

  // Every client tells its reads apart by tag, so finished slots are
  // delivered in any order
  assign pick_request = slot_done & slot_fits;

  for (genvar s = 0; s < READ_SLOTS; s++) begin : g_slot_info
    assign slot_info[s] = '{
            client: slot_client[s],
            tag: slot_tag[s],
            lines: slot_lines[s],
            hit: slot_hit[s],
            entry: slot_entry[s],
            need_hbm: slot_need_hbm[s],
            error: slot_error[s],
            poisoned: slot_poisoned[s]
        };
  end

  // The fields of the picked slot come out of the arbiter with it
  hd_mem_pick #(
      .N    (READ_SLOTS),
      .WIDTH(SLOT_INFO_W)
  ) u_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (pick_request),
      .request_data(slot_info),
      .advance     (d0_take && pick_valid),
      .grant       (pick_onehot),
      .grant_index (pick_index),
      .grant_valid (pick_valid),
      .grant_data  (pick_info)
  );

  assign d0_take = !d0_valid || d0_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d0_valid <= 1'b0;
    end else if (d0_take) begin
      d0_valid <= pick_valid;
    end
  end

  // The last-line flag is a register of its own, and the hits and entries
  // shift down a line per cycle, so the index drives only the buffer
  // address. A copy of the index feeds the buffer macros, to keep their load
  // off the delivery control.
  always_ff @(posedge clk) begin
    if (d0_take) begin
      if (pick_valid) begin
        d0_slot     <= pick_index;
        d0_client   <= pick_info.client;
        d0_tag      <= pick_info.tag;
        d0_lines    <= pick_info.lines;
        d0_hit      <= pick_info.hit;
        d0_entry    <= pick_info.entry;
        d0_need_hbm <= pick_info.need_hbm;
        d0_error    <= pick_info.error;
        d0_poisoned <= pick_info.poisoned;
        d0_last     <= pick_info.lines == '0;
      end
      d0_index        <= '0;
      d0_buffer_index <= '0;
    end else begin
      d0_index        <= d0_index + 1'b1;
      d0_buffer_index <= d0_buffer_index + 1'b1;
      d0_hit          <= d0_hit >> 1;
      d0_entry        <= d0_entry >> ENTRY_W;
      d0_last         <= (d0_index + 1'b1) == d0_lines;
    end
  end

  always_comb begin
    retire_onehot = '0;
    if (d0_valid && d0_last) begin
      retire_onehot[d0_slot] = 1'b1;
    end
  end

  // Space in each client's read response FIFO, taken for a whole slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d0_fresh <= 1'b0;
    end else begin
      d0_fresh <= d0_take && pick_valid;
    end
  end

  for (genvar c = 0; c < CLIENTS; c++) begin : g_credit
    assign take[c] = (d0_fresh && (d0_client == hd_mem_client_e'(c))) ?
        READ_CREDIT_W'(d0_lines) + 1'b1 : '0;
    assign available[c] = credit[c] - take[c];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        credit[c] <= READ_CREDIT_W'(READ_RSP_DEPTH);
      end else begin
        credit[c] <= available[c] + READ_CREDIT_W'(credit_return[c]);
      end
    end
  end

  assign buffer_read         = d0_valid && d0_need_hbm;
  assign buffer_read_address = {d0_slot, d0_buffer_index};
  assign pin_release         = d0_valid && d0_hit[0];
  assign pin_release_entry   = d0_entry[0];
  assign read_error          = d0_valid && (d0_index == '0) && d0_error;
  assign read_poisoned       = d0_valid && (d0_index == '0) && d0_poisoned;

  logic                              d1_valid;
  hd_mem_client_e                    d1_client;
  logic           [       TAG_W-1:0] d1_tag;
  logic           [LINE_INDEX_W-1:0] d1_index;
  logic                              d1_last;
  logic                              d1_error;
  logic                              d1_hit;
  logic           [      LINE_W-1:0] d1_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d1_valid <= 1'b0;
    end else begin
      d1_valid <= d0_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (d0_valid) begin
      d1_client <= d0_client;
      d1_tag    <= d0_tag;
      d1_index  <= d0_index;
      d1_last   <= d0_last;
      d1_error  <= d0_error;
      d1_hit    <= d0_hit[0];
    end
  end

  for (genvar b = 0; b < LINE_BYTES; b++) begin : g_merge_mask
    assign d1_mask[8*b+:8] = {8{d1_hit && forward_strobe[b]}};
  end

  assign push_valid     = d1_valid;
  assign push_client    = d1_client;
  assign push_rsp.write = 1'b0;
  assign push_rsp.tag   = d1_tag;
  assign push_rsp.index = d1_index;
  assign push_rsp.last  = d1_last;
  assign push_rsp.error = d1_error;
  assign push_rsp.data  = d1_error ? '0 : ((buffer_data & ~d1_mask) | (forward_data & d1_mask));

endmodule
