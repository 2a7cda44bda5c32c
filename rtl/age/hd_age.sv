// =============================================================================
// hd_age.sv: timer wheel, expiry tasks and flow-end records
// =============================================================================

module hd_age
  import hd_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic    [TIME_W-1:0] time_ns,
    // the aging fields and the base addresses of the configuration are used
    /* verilator lint_off UNUSEDSIGNAL */
    input hd_cfg_t              cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [LOAD_W-1:0] load_number,

    // Table clear
    input  logic clear_start,
    output logic clear_busy,

    hd_teardown_if.dst  teardown,
    hd_event_if.src     event_out,
    hd_slot_note_if.dst slot_note,
    hd_slot_task_if.src slot_task,
    hd_ctl_done_if.dst  ctl_done_ftab,
    hd_ctl_done_if.dst  ctl_done_bind,
    hd_mem_if.client    mem,
    hd_ret_age_if.age   ret_age,

    output logic [    LOAD_W-1:0] load_floor,
    output logic [RET_TICK_W-1:0] ret_tick,

    output logic stat_flow_end,
    output logic stat_entry_lost,
    output logic stat_expiry_task,
    output logic stat_renumber_task
);

  localparam logic [31:0] NO_SLOT = 32'hFFFF_FFFF;

  // ---------------------------------------------------------------------------
  // Notice
  // ---------------------------------------------------------------------------

  // Only the fields of the flow-end record are read
  /* verilator lint_off UNUSEDSIGNAL */
  hd_teardown_t                notice;
  hd_state_line_t              state_line;
  hd_key_line_t                key_line;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        take;
  logic                        established;
  logic                        reported;
  logic                        held_valid;
  logic                        summed;
  logic                        held_move;
  logic                        error_pick;
  logic           [TIME_W-1:0] held_time;
  logic           [TIME_W-1:0] held_last_time;
  logic                        held_borrow;
  logic           [       1:0] held_no_isn;
  logic           [1:0][SEQ_W-1:0] held_offset;
  hd_dir_state_t  [       1:0] arriving;

  // The notice is registered before its record is built, which keeps the
  // byte counts and the last time off the input port's delay. The time of
  // the take travels with it, so the record is the same as if built at once.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else if (take) begin
      held_valid <= 1'b1;
    end else if (held_move) begin
      held_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      notice    <= teardown.notice;
      held_time <= time_ns;
    end
  end

  // The sequence sums of the byte counts and the compare of the last time
  // are taken from the held notice in the cycle after the take, so neither
  // the port nor the record's path holds a sum or a compare. A notice
  // therefore waits one cycle before its record is built.
  assign arriving = {notice.record.state_line.dir1, notice.record.state_line.dir0};

  always_ff @(posedge clk) begin
    if (!rst_n || take) begin
      summed <= 1'b0;
    end else if (held_valid) begin
      summed <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (held_valid && !summed) begin
      for (int dir = 0; dir < 2; dir++) begin
        held_no_isn[dir] <= !arriving[dir].flags.isn_valid && arriving[dir].isn != '1;
        held_offset[dir] <= arriving[dir].next_seq + ~arriving[dir].isn -
            SEQ_W'(arriving[dir].flags.fin_seen);
      end
      held_last_time <= line_time_unborrowed(notice.record.state_line.last_time, held_time);
      held_borrow    <= line_time_borrow(notice.record.state_line.last_time, held_time);
    end
  end

  assign state_line     = notice.record.state_line;
  assign key_line       = notice.record.key_line;

  // A record that was never inserted belongs to a half-open flow unless the
  // handshake completed, which shows as an ACK seen in each direction: the
  // responder's SYN-ACK and the initiator's third segment
  assign established    = state_line.dir0.tcp_flags[TCP_ACK] && state_line.dir1.tcp_flags[TCP_ACK];
  assign reported       = notice.slot_valid || established;

  assign held_move      = held_valid && summed && !error_pick &&
      (!event_out.valid || event_out.ready);
  assign teardown.ready = rst_n && (!held_valid || held_move);
  assign take           = teardown.valid && teardown.ready;

  // ---------------------------------------------------------------------------
  // Error records
  // ---------------------------------------------------------------------------

  // Entries that found no block, and blocks that stayed unreadable, are
  // reported as error records ahead of flow-end records. Losses that come
  // while a record of their kind waits are added to its count.
  localparam int LOST_W = TIMER_BLOCK_W + 3;

  logic                       no_block_valid;
  logic          [      31:0] no_block_count;
  logic                       unreadable_valid;
  logic          [      31:0] unreadable_count;
  logic                       unreadable;
  logic          [LOST_W-1:0] unreadable_lost;
  logic                       error_no_block;
  hd_event_hdr_t              error_header;

  assign error_pick = (no_block_valid || unreadable_valid) && (!event_out.valid || event_out.ready);
  assign error_no_block = no_block_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      no_block_valid   <= 1'b0;
      no_block_count   <= '0;
      unreadable_valid <= 1'b0;
      unreadable_count <= '0;
    end else begin
      if (error_pick && error_no_block) begin
        no_block_valid <= stat_entry_lost;
        no_block_count <= 32'(stat_entry_lost);
      end else if (stat_entry_lost) begin
        no_block_valid <= 1'b1;
        no_block_count <= no_block_count + 1'b1;
      end

      if (error_pick && !error_no_block) begin
        unreadable_valid <= unreadable;
        unreadable_count <= 32'(unreadable_lost);
      end else if (unreadable) begin
        unreadable_valid <= 1'b1;
        unreadable_count <= unreadable_count + 32'(unreadable_lost);
      end
    end
  end

  always_comb begin
    error_header         = '0;
    error_header.kind    = EVENT_ERROR;
    error_header.reason  = error_no_block ? MEMERR_NO_BLOCK : MEMERR_TIMER_LOST;
    error_header.count   = error_no_block ? no_block_count : unreadable_count;
    error_header.slot    = NO_SLOT;
    error_header.time_ns = time_ns;
  end

  // ---------------------------------------------------------------------------
  // Flow-end record
  // ---------------------------------------------------------------------------

  hd_event_hdr_t header;
  hd_end_body_t  body;

  // The count of dir_bytes from its held sum: a FIN that took the sum below
  // zero borrows from the wrap count
  function automatic logic [WRAP_W+SEQ_W-1:0] held_bytes(logic [WRAP_W-1:0] wrap, logic fin_seen,
                                                         logic [SEQ_W-1:0] offset, logic no_isn);
    logic borrow;
    borrow = fin_seen && offset == '1;
    return no_isn ? '0 : {wrap - WRAP_W'(borrow), offset};
  endfunction

  always_comb begin
    header              = '0;
    header.kind         = EVENT_FLOW_END;
    header.reason       = notice.reason;
    header.slot         = notice.slot_valid ? 32'(notice.slot) : NO_SLOT;
    header.flow_id      = key_line.flow_id;
    header.time_ns      = held_time;

    body                = '0;
    body.key            = key_line.key;
    body.first_time     = key_line.created;
    body.last_time      = line_time_borrowed(held_last_time, held_borrow);
    body.dir0.packets   = state_line.dir0.packets;
    body.dir0.bytes     = 64'(held_bytes(
        state_line.dir0.wrap, state_line.dir0.flags.fin_seen, held_offset[0], held_no_isn[0]
    ));
    body.dir0.tcp_flags = state_line.dir0.tcp_flags;
    body.dir1.packets   = state_line.dir1.packets;
    body.dir1.bytes     = 64'(held_bytes(
        state_line.dir1.wrap, state_line.dir1.flags.fin_seen, held_offset[1], held_no_isn[1]
    ));
    body.dir1.tcp_flags = state_line.dir1.tcp_flags;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_out.valid <= 1'b0;
    end else if (held_move) begin
      event_out.valid <= reported;
    end else if (error_pick) begin
      event_out.valid <= 1'b1;
    end else if (event_out.ready) begin
      event_out.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (held_move && reported) begin
      event_out.event_rec <= '{hdr: header, body: body};
    end else if (error_pick) begin
      event_out.event_rec <= '{hdr: error_header, body: '0};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_flow_end <= 1'b0;
    end else begin
      stat_flow_end <= held_move && reported;
    end
  end


  // ---------------------------------------------------------------------------
  // Timer wheel
  // ---------------------------------------------------------------------------

  localparam int VISITS = 64;
  localparam int VISIT_W = $clog2(VISITS);
  localparam int READ_TAGS = 32;
  localparam int READ_TAG_W = $clog2(READ_TAGS);
  localparam int WALKS = 8;
  localparam int WALK_W = $clog2(WALKS);
  localparam int TABLE_HIGH_W = HBM_LINE_ADDR_W - SLOT_W - 1;
  localparam int TIMER_HIGH_W = HBM_LINE_ADDR_W - TIMER_BLOCK_W;

  logic [HBM_LINE_ADDR_W-1:0] table_line_base;
  logic [   TABLE_HIGH_W-1:0] table_high_next;
  logic [HBM_LINE_ADDR_W-1:0] timer_line_base;
  logic [   TIMER_HIGH_W-1:0] timer_high_next;

  // The line bases are registered, which keeps the configuration port off
  // the address sums. The bits of each base above a slot's line offset or a
  // block number are registered once more with one added, so an address adds
  // only the slot's or the block's width and picks its high bits by the carry.
  always_ff @(posedge clk) begin
    table_line_base <= cfg.table_base[HBM_ADDR_W-1:HBM_ADDR_W-HBM_LINE_ADDR_W];
    table_high_next <= cfg.table_base[HBM_ADDR_W-1-:TABLE_HIGH_W] + 1'b1;
    timer_line_base <= cfg.timer_base[HBM_ADDR_W-1:HBM_ADDR_W-HBM_LINE_ADDR_W];
    timer_high_next <= cfg.timer_base[HBM_ADDR_W-1-:TIMER_HIGH_W] + 1'b1;
  end

  logic            [       TICK_W-1:0] position;
  logic            [       TIME_W-1:0] fire_time;
  logic                                fire;
  logic                                arm_valid;
  logic                                arm_ready;
  logic                                arm_drop;
  logic            [       TICK_W-1:0] arm_base;
  logic            [       TICK_W-1:0] arm_distance;
  hd_timer_entry_t                     arm_entry;
  logic                                entry_valid;
  logic                                entry_ready;
  hd_timer_entry_t                     entry;
  logic            [              4:0] entry_count;
  logic            [          WALKS:0] walking;
  logic                                line_valid;
  logic                                line_ready;
  logic            [HBM_LINE_ADDR_W-1:0] line_address;
  logic            [       LINE_W-1:0] line_data;
  logic                                push_valid;
  logic                                push_ready;
  logic            [TIMER_BLOCK_W-1:0] push_block;
  hd_timer_link_t                      push_link;
  logic                                walk_read_valid;
  logic                                walk_read_ready;
  logic            [TIMER_BLOCK_W-1:0] walk_read_block;
  logic            [       WALK_W-1:0] walk_read_walk;
  logic                                walk_rsp_valid;
  logic                                chain_read_valid;
  logic                                chain_read_ready;
  logic            [TIMER_BLOCK_W-1:0] chain_read_block;
  logic                                chain_rsp_valid;

  hd_age_wheel #(
      .WALKS(WALKS)
  ) u_wheel (
      .clk             (clk),
      .rst_n           (rst_n),
      .time_ns         (time_ns),
      .tick_ns         (cfg.tick_ns),
      .line_base       (timer_line_base),
      .line_high_next  (timer_high_next),
      .clear           (clear_start),
      .clear_busy      (clear_busy),
      .position        (position),
      .fire_time       (fire_time),
      .fire            (fire),
      .arm_valid       (arm_valid),
      .arm_ready       (arm_ready),
      .arm_drop        (arm_drop),
      .arm_base        (arm_base),
      .arm_distance    (arm_distance),
      .arm_entry       (arm_entry),
      .stat_lost       (stat_entry_lost),
      .entry_valid     (entry_valid),
      .entry_ready     (entry_ready),
      .entry           (entry),
      .entry_count     (entry_count),
      .walking         (walking),
      .line_valid      (line_valid),
      .line_ready      (line_ready),
      .line_address    (line_address),
      .line_data       (line_data),
      .push_valid      (push_valid),
      .push_ready      (push_ready),
      .push_block      (push_block),
      .push_link       (push_link),
      .walk_read_valid (walk_read_valid),
      .walk_read_ready (walk_read_ready),
      .walk_read_block (walk_read_block),
      .walk_read_walk  (walk_read_walk),
      .walk_rsp_valid  (walk_rsp_valid),
      .walk_rsp_walk   (mem.rsp.tag[WALK_W-1:0]),
      .walk_rsp_error  (mem.rsp.error),
      .walk_rsp_data   (mem.rsp.data),
      .chain_read_valid(chain_read_valid),
      .chain_read_ready(chain_read_ready),
      .chain_read_block(chain_read_block),
      .chain_rsp_valid (chain_rsp_valid),
      .chain_rsp_error (mem.rsp.error),
      .chain_rsp_link  (mem.rsp.data[63:0]),
      .unreadable      (unreadable),
      .unreadable_lost (unreadable_lost)
  );

  // The stamp of a new key line is the low bits of the position
  always_ff @(posedge clk) begin
    slot_note.stamp <= position[TIMER_STAMP_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // Visits
  // ---------------------------------------------------------------------------

  logic                                  read_valid;
  logic                                  read_ready;
  logic            [HBM_LINE_ADDR_W-1:0] read_line;
  logic            [     READ_TAG_W-1:0] read_tag;
  logic                                  record_rsp_valid;
  logic            [         VISITS-1:0] busy;
  logic                                  capture_valid;
  logic            [        VISIT_W-1:0] capture_visit;
  hd_timer_entry_t                       capture_entry;
  hd_ret_done_t                          capture_done;
  logic                                  finish_valid;
  logic            [        VISIT_W-1:0] finish_visit;

  // Acknowledgement ticks of the state line are bits [11:4] of the position
  assign ret_tick = position[TICK_W-1:TICK_W-RET_TICK_W];

  hd_age_visit #(
      .VISITS   (VISITS),
      .READ_TAGS(READ_TAGS)
  ) u_visit (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_ns           (time_ns),
      .cfg               (cfg),
      .table_line_base   (table_line_base),
      .table_high_next   (table_high_next),
      .load_number       (load_number),
      .clear             (clear_start),
      .position          (position),
      .fire_time         (fire_time),
      .entry_valid       (entry_valid),
      .entry_ready       (entry_ready),
      .entry             (entry),
      .read_valid        (read_valid),
      .read_ready        (read_ready),
      .read_line         (read_line),
      .read_tag          (read_tag),
      .rsp_valid         (record_rsp_valid),
      .rsp_tag           (mem.rsp.tag[READ_TAG_W-1:0]),
      .rsp_index         (mem.rsp.index[0]),
      .rsp_error         (mem.rsp.error),
      .rsp_data          (mem.rsp.data),
      .task_valid        (slot_task.valid),
      .task_ready        (slot_task.ready),
      .task_req          (slot_task.req),
      .done_ftab_valid   (ctl_done_ftab.valid),
      .done_ftab         (ctl_done_ftab.done),
      .done_bind_valid   (ctl_done_bind.valid),
      .done_bind         (ctl_done_bind.done),
      .note_valid        (slot_note.valid),
      .note_ready        (slot_note.ready),
      .note              (slot_note.note),
      .arm_valid         (arm_valid),
      .arm_ready         (arm_ready),
      .arm_drop          (arm_drop),
      .arm_base          (arm_base),
      .arm_distance      (arm_distance),
      .arm_entry         (arm_entry),
      .capture_valid     (capture_valid),
      .capture_visit     (capture_visit),
      .capture_entry     (capture_entry),
      .capture_done      (capture_done),
      .finish_valid      (finish_valid),
      .finish_visit      (finish_visit),
      .busy              (busy),
      .stat_expiry_task  (stat_expiry_task),
      .stat_renumber_task(stat_renumber_task)
  );

  hd_age_release #(
      .VISITS(VISITS)
  ) u_release (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear_start),
      .capture_valid(capture_valid),
      .capture_visit(capture_visit),
      .capture_entry(capture_entry),
      .capture_done (capture_done),
      .finish_valid (finish_valid),
      .finish_visit (finish_visit),
      .ret_age      (ret_age)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  // The wheel's tail register is waited for as one more walk
  hd_age_sweep #(
      .VISITS(VISITS),
      .WALKS (WALKS + 1)
  ) u_sweep (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear_start),
      .load_number(load_number),
      .fire       (fire),
      .walking    (walking),
      .entry_count(entry_count),
      .entry_take (entry_valid && entry_ready),
      .busy       (busy),
      .load_floor (load_floor),
      .sweeping   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Memory port
  // ---------------------------------------------------------------------------

  hd_age_mem #(
      .READ_TAG_W(READ_TAG_W),
      .WALK_W    (WALK_W)
  ) u_mem (
      .clk             (clk),
      .rst_n           (rst_n),
      .timer_line_base (timer_line_base),
      .line_valid      (line_valid),
      .line_ready      (line_ready),
      .line_address    (line_address),
      .line_data       (line_data),
      .push_valid      (push_valid),
      .push_ready      (push_ready),
      .push_block      (push_block),
      .push_link       (push_link),
      .walk_read_valid (walk_read_valid),
      .walk_read_ready (walk_read_ready),
      .walk_read_block (walk_read_block),
      .walk_read_walk  (walk_read_walk),
      .chain_read_valid(chain_read_valid),
      .chain_read_ready(chain_read_ready),
      .chain_read_block(chain_read_block),
      .read_valid      (read_valid),
      .read_ready      (read_ready),
      .read_line       (read_line),
      .read_tag        (read_tag),
      .walk_rsp_valid  (walk_rsp_valid),
      .chain_rsp_valid (chain_rsp_valid),
      .record_rsp_valid(record_rsp_valid),
      .mem             (mem)
  );

endmodule
