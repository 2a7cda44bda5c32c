// =============================================================================
// hd_age_visit.sv: record visits, expiry tasks and wheel arms
// =============================================================================

// Each visit holds one wheel entry from its record read to its outcome. A
// slot notice that touches a visit's slot marks the visit disturbed, and a
// disturbed visit never arms, because the notice has armed the slot's new
// owner. The mark is checked at the wheel's arm handshake, which serializes
// visit arms with notice arms. An entry is live while its stamp matches the
// timer field, which the flow table writes with the key line.
module hd_age_visit
  import hd_pkg::*;
#(
    parameter  int VISITS      = 64,
    parameter  int READ_TAGS   = 32,
    localparam int VISIT_W     = $clog2(VISITS),
    localparam int READ_TAG_W  = $clog2(READ_TAGS),
    localparam int LINE_LOW_W  = SLOT_W + 1,
    localparam int LINE_HIGH_W = HBM_LINE_ADDR_W - LINE_LOW_W
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic    [         TIME_W-1:0] time_ns,
    // only the timeouts and the tick period are used
    /* verilator lint_off UNUSEDSIGNAL */
    input hd_cfg_t                       cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [HBM_LINE_ADDR_W-1:0] table_line_base,
    input logic    [    LINE_HIGH_W-1:0] table_high_next,
    input logic    [         LOAD_W-1:0] load_number,
    input logic                          clear,

    // Wheel
    input logic [TICK_W-1:0] position,
    input logic [TIME_W-1:0] fire_time,

    // Entries of fired ticks
    input  logic            entry_valid,
    output logic            entry_ready,
    input  hd_timer_entry_t entry,

    // Record reads
    output logic                       read_valid,
    input  logic                       read_ready,
    output logic [HBM_LINE_ADDR_W-1:0] read_line,
    output logic [     READ_TAG_W-1:0] read_tag,
    input  logic                       rsp_valid,
    input  logic [     READ_TAG_W-1:0] rsp_tag,
    input  logic                       rsp_index,
    input  logic                       rsp_error,
    input  logic [         LINE_W-1:0] rsp_data,

    // Tasks by slot and their outcome
    output logic          task_valid,
    input  logic          task_ready,
    output hd_slot_task_t task_req,
    input  logic          done_ftab_valid,
    // A task the flow table answers itself released no span
    /* verilator lint_off UNUSEDSIGNAL */
    input  hd_ctl_done_t  done_ftab,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          done_bind_valid,
    input  hd_ctl_done_t  done_bind,

    // Slot notices
    input  logic          note_valid,
    output logic          note_ready,
    input  hd_slot_note_t note,

    // Arms towards the wheel
    output logic                         arm_valid,
    input  logic                         arm_ready,
    output logic                         arm_drop,
    output logic            [TICK_W-1:0] arm_base,
    output logic            [TICK_W-1:0] arm_distance,
    output hd_timer_entry_t              arm_entry,

    // Spans released by control tasks
    output logic                          capture_valid,
    output logic            [VISIT_W-1:0] capture_visit,
    output hd_timer_entry_t               capture_entry,
    output hd_ret_done_t                  capture_done,
    input  logic                          finish_valid,
    input  logic            [VISIT_W-1:0] finish_visit,

    output logic [VISITS-1:0] busy,

    output logic stat_expiry_task,
    output logic stat_renumber_task
);

  // ---------------------------------------------------------------------------
  // Visit table
  // ---------------------------------------------------------------------------

  logic            [ VISITS-1:0]             key_ok;
  logic            [ VISITS-1:0]             disturbed;
  logic            [ VISITS-1:0]             task_pending;
  logic            [ VISITS-1:0]             task_wait;
  logic            [ VISITS-1:0]             arm_pending;
  logic            [ VISITS-1:0]             release_wait;
  logic            [ VISITS-1:0][       1:0] visit_aged;
  hd_task_kind_e   [ VISITS-1:0]             task_kind;
  hd_timer_entry_t [ VISITS-1:0]             visit_entry;
  logic            [ VISITS-1:0][TICK_W-1:0] visit_base;
  logic            [ VISITS-1:0][TICK_W-1:0] visit_distance;

  logic                                      free_found;
  logic            [VISIT_W-1:0]             free_visit;
  logic                                      start;

  hd_prio_enc #(
      .N(VISITS)
  ) u_free (
      .request(~busy),
      .index  (free_visit),
      .found  (free_found)
  );

  // ---------------------------------------------------------------------------
  // Read tags
  // ---------------------------------------------------------------------------

  // A visit holds a memory tag only while its record read is out, so the
  // visits waiting for their tasks don't limit the reads
  logic [ READ_TAGS-1:0]              tag_busy;
  logic [ READ_TAGS-1:0][VISIT_W-1:0] tag_visit;
  logic                               tag_found;
  logic [READ_TAG_W-1:0]              free_tag;
  logic [   VISIT_W-1:0]              rsp_visit;

  hd_prio_enc #(
      .N(READ_TAGS)
  ) u_free_tag (
      .request(~tag_busy),
      .index  (free_tag),
      .found  (tag_found)
  );

  logic                  address_valid;
  logic                  address_move;
  logic [    SLOT_W-1:0] address_slot;
  logic [READ_TAG_W-1:0] address_tag;

  assign address_move = !read_valid || read_ready;
  assign entry_ready = rst_n && !clear && free_found && tag_found &&
      (!address_valid || address_move);
  assign start = entry_valid && entry_ready;
  assign rsp_visit = tag_visit[rsp_tag];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_busy <= '0;
    end else begin
      if (rsp_valid && rsp_index) begin
        tag_busy[rsp_tag] <= 1'b0;
      end
      if (start) begin
        tag_busy[free_tag] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      tag_visit[free_tag] <= free_visit;
    end
  end

  // ---------------------------------------------------------------------------
  // Record read
  // ---------------------------------------------------------------------------

  // The slot is registered at the start and its line address formed in the
  // next cycle, which keeps the entry queue's read off the address sum
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      address_valid <= 1'b0;
    end else if (start) begin
      address_valid <= 1'b1;
    end else if (address_move) begin
      address_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      address_slot <= entry.slot;
      address_tag  <= free_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else if (address_valid && address_move) begin
      read_valid <= 1'b1;
    end else if (read_ready) begin
      read_valid <= 1'b0;
    end
  end

  logic [LINE_LOW_W:0] line_low;

  assign line_low = {1'b0, table_line_base[LINE_LOW_W-1:0]} + {1'b0, address_slot, 1'b0};

  always_ff @(posedge clk) begin
    if (address_valid && address_move) begin
      read_line <= {
        line_low[LINE_LOW_W] ? table_high_next : table_line_base[HBM_LINE_ADDR_W-1:LINE_LOW_W],
        line_low[LINE_LOW_W-1:0]
      };
      read_tag <= address_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Key line check
  // ---------------------------------------------------------------------------

  // Only the identity and timer fields of the key line are checked. They are
  // registered as they arrive and compared with the visit's entry in the
  // next cycle, which keeps the memory port off the visit table's read. The
  // state line's stage after next reads the result.
  /* verilator lint_off UNUSEDSIGNAL */
  hd_key_line_t                   key_line;
  hd_state_line_t                 state_line;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           key_seen;
  logic           [  VISIT_W-1:0] key_visit;
  logic                           key_live;
  logic           [FLOW_ID_W-1:0] key_flow_id;
  logic           [   TICK_W-1:0] key_tick;
  logic                           key_match;

  assign key_line   = rsp_data;
  assign state_line = rsp_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_seen <= 1'b0;
    end else begin
      key_seen <= rsp_valid && !rsp_index;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_valid && !rsp_index) begin
      key_visit   <= rsp_visit;
      key_live    <= !rsp_error && key_line.flags[KEY_LINE_VALID] && key_line.timer_valid;
      key_flow_id <= key_line.flow_id;
      key_tick    <= key_line.timer_tick;
    end
  end

  assign key_match = key_live && key_flow_id == visit_entry[key_visit].flow_id &&
      key_tick == TICK_W'(visit_entry[key_visit].spare);

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [VISIT_W-1:0] visit;
    logic               stale;
    logic               expired;
    logic               renumber;
    logic [1:0]         aged;
    logic               retain_due;
    logic [TICK_W-1:0]  retain_ticks;
    logic [TICK_W-1:0]  base;
  } decision_t;

  logic                                   judge_valid;
  logic [    VISIT_W-1:0]                 judge_visit;
  logic                                   judge_error;
  logic [LAST_TIME_W-1:0]                 judge_stored;
  logic [     TIME_W-1:0]                 judge_time;
  logic [     LOAD_W-1:0]                 judge_load;
  logic [            1:0]                 judge_retained;
  logic [            1:0][RET_TICK_W-1:0] judge_ack_tick;
  logic [           31:0]                 judge_timeout;
  logic [           31:0]                 timeout;

  // The timeout is chosen with the response, so the configuration port
  // reaches only a register
  always_comb begin
    case (state_line.state)
      FLOW_ESTABLISHED:            timeout = cfg.timeout_established;
      FLOW_FIN_WAIT, FLOW_CLOSING: timeout = cfg.timeout_closing;
      FLOW_UDP:                    timeout = cfg.timeout_udp;
      default:                     timeout = cfg.timeout_closed;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      judge_valid <= 1'b0;
    end else begin
      judge_valid <= rsp_valid && rsp_index;
    end
  end

  // The stored last time and the time of the response are registered as
  // they arrive, and the full last time is formed in the next stage, which
  // keeps the memory and time ports off its compare
  always_ff @(posedge clk) begin
    if (rsp_valid && rsp_index) begin
      judge_visit <= rsp_visit;
      judge_error <= rsp_error;
      judge_stored <= state_line.last_time;
      judge_time <= time_ns;
      judge_load <= state_line.load_number;
      judge_retained <= {state_line.dir1.retainer != '0, state_line.dir0.retainer != '0};
      judge_ack_tick <= {state_line.dir1.ack_tick, state_line.dir0.ack_tick};
      judge_timeout <= timeout;
    end
  end

  // Last time
  logic                               last_valid;
  logic [VISIT_W-1:0]                 last_visit;
  logic                               last_stale;
  logic [ TIME_W-1:0]                 last_time;
  logic                               last_borrow;
  logic [ TIME_W-1:0]                 last_full;
  logic [ LOAD_W-1:0]                 last_load;
  logic [        1:0]                 last_retained;
  logic [        1:0][RET_TICK_W-1:0] last_ack_tick;
  logic [       31:0]                 last_timeout;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
    end else begin
      last_valid <= judge_valid;
    end
  end

  always_ff @(posedge clk) begin
    last_visit    <= judge_visit;
    last_stale    <= judge_error || !key_ok[judge_visit];
    last_time     <= line_time_unborrowed(judge_stored, judge_time);
    last_borrow   <= line_time_borrow(judge_stored, judge_time);
    last_load     <= judge_load;
    last_retained <= judge_retained;
    last_ack_tick <= judge_ack_tick;
    last_timeout  <= judge_timeout;
  end

  // Deadline sum. The carry of the timeout's sum is added to the high bits
  // in the next stage, which keeps the 64-bit sum off one cycle. The upper
  // half of the timeout's sum is formed for both carries of the lower half.
  // The last time's borrow is taken here, and it reaches only bits above
  // the timeout's sum.
  localparam int LOW_W = 32;
  localparam int UNIT_W = 10;
  localparam int HIGH_W = TIME_W - LOW_W - UNIT_W;
  localparam int HALF_W = LOW_W / 2;

  logic [HALF_W:0] sum_lower;
  logic [HALF_W:0] sum_upper_plain;
  logic [HALF_W:0] sum_upper_carried;
  logic            sum_carry;

  assign last_full = line_time_borrowed(last_time, last_borrow);
  assign sum_lower = (HALF_W + 1)'(last_full[UNIT_W+:HALF_W]) +
      (HALF_W + 1)'(last_timeout[HALF_W-1:0]);
  assign sum_upper_plain = (HALF_W + 1)'(last_full[UNIT_W+HALF_W+:HALF_W]) +
      (HALF_W + 1)'(last_timeout[LOW_W-1:HALF_W]);
  assign sum_upper_carried = (HALF_W + 1)'(last_full[UNIT_W+HALF_W+:HALF_W]) +
      (HALF_W + 1)'(last_timeout[LOW_W-1:HALF_W]) + (HALF_W + 1)'(1);
  assign sum_carry = sum_lower[HALF_W];

  logic                               sum_valid;
  logic [VISIT_W-1:0]                 sum_visit;
  logic                               sum_stale;
  logic                               sum_renumber;
  logic [ HIGH_W-1:0]                 sum_high;
  logic [    LOW_W:0]                 sum_low;
  logic [ UNIT_W-1:0]                 sum_unit;
  logic [        1:0]                 sum_retained;
  logic [        1:0][RET_TICK_W-1:0] sum_ack_tick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= last_valid;
    end
  end

  always_ff @(posedge clk) begin
    sum_visit    <= last_visit;
    sum_stale    <= last_stale;
    sum_renumber <= last_load != load_number;
    sum_high     <= last_full[TIME_W-1-:HIGH_W];
    sum_low      <= {sum_carry ? sum_upper_carried : sum_upper_plain, sum_lower[HALF_W-1:0]};
    sum_unit     <= last_full[UNIT_W-1:0];
    sum_retained <= cfg.retain_age != '0 ? last_retained : 2'b00;
    sum_ack_tick <= last_ack_tick;
  end

  // Deadline
  logic                               deadline_valid;
  logic [VISIT_W-1:0]                 deadline_visit;
  logic                               deadline_stale;
  logic                               deadline_renumber;
  logic [ TIME_W-1:0]                 deadline;
  logic [        1:0]                 deadline_retained;
  logic [        1:0][RET_TICK_W-1:0] deadline_ack_tick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deadline_valid <= 1'b0;
    end else begin
      deadline_valid <= sum_valid;
    end
  end

  always_ff @(posedge clk) begin
    deadline_visit    <= sum_visit;
    deadline_stale    <= sum_stale;
    deadline_renumber <= sum_renumber;
    deadline          <= {sum_high + HIGH_W'(sum_low[LOW_W]), sum_low[LOW_W-1:0], sum_unit};
    deadline_retained <= sum_retained;
    deadline_ack_tick <= sum_ack_tick;
  end

  // Retained spans. A span is aged once the wheel's bits [11:4] have moved
  // RETAIN_AGE past its acknowledgement tick, modulo 256. A younger span
  // brings the entry back at the first tick of that age.
  localparam int TICK_LOW_W = TICK_W - RET_TICK_W;

  logic [       1:0]                 span_aged;
  logic [       1:0]                 span_due;
  logic [       1:0][RET_TICK_W-1:0] span_age;
  logic [       1:0][    TICK_W-1:0] span_ticks;
  logic [TICK_W-1:0]                 retain_ticks;

  always_comb begin
    for (int dir = 0; dir < 2; dir++) begin
      span_age[dir] = position[TICK_W-1:TICK_LOW_W] - deadline_ack_tick[dir];
      span_aged[dir] = deadline_retained[dir] && span_age[dir] >= cfg.retain_age;
      span_due[dir] = deadline_retained[dir] && !span_aged[dir];
      span_ticks[dir] = {cfg.retain_age - span_age[dir], TICK_LOW_W'(0)} -
          TICK_W'(position[TICK_LOW_W-1:0]);
    end
    if (span_due == 2'b11) begin
      retain_ticks = span_ticks[0] < span_ticks[1] ? span_ticks[0] : span_ticks[1];
    end else begin
      retain_ticks = span_due[1] ? span_ticks[1] : span_ticks[0];
    end
  end

  // Outcome and distance
  logic                     span_valid;
  decision_t                span;
  logic        [      32:0] span_low;
  logic        [      31:0] span_deadline_high;
  logic        [      31:0] span_fire_high;
  logic                     reach_in_valid;
  logic signed [      63:0] reach_delta;
  decision_t                reach_in;
  logic                     reach_out_valid;
  logic        [TICK_W-1:0] reach_ticks;
  decision_t                reach_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      span_valid     <= 1'b0;
      reach_in_valid <= 1'b0;
    end else begin
      span_valid     <= deadline_valid;
      reach_in_valid <= span_valid;
    end
  end

  // The time is registered ahead of the expiry compare, which keeps the time
  // port off it. A flow that falls due in that cycle is placed again.
  logic [TIME_W-1:0] expiry_time;

  always_ff @(posedge clk) begin
    expiry_time <= time_ns;
  end

  always_ff @(posedge clk) begin
    span.visit        <= deadline_visit;
    span.stale        <= deadline_stale;
    span.expired      <= deadline <= expiry_time;
    span.renumber     <= deadline_renumber;
    span.aged         <= span_aged;
    span.retain_due   <= span_due != '0;
    span.retain_ticks <= retain_ticks;
    span.base         <= position;
  end

  // The distance from the fire time to the deadline is taken in two halves,
  // the low one with the outcome and the high one in the next stage
  always_ff @(posedge clk) begin
    span_low           <= {1'b0, deadline[31:0]} - {1'b0, fire_time[31:0]};
    span_deadline_high <= deadline[TIME_W-1:32];
    span_fire_high     <= fire_time[TIME_W-1:32];
  end

  always_ff @(posedge clk) begin
    reach_in <= span;
    reach_delta <= $signed(
        {span_deadline_high - span_fire_high - 32'(span_low[32]), span_low[31:0]}
    );
  end

  logic [TICK_W-1:0] arm_ticks;
  logic [TICK_W-1:0] due_ticks;
  logic [TICK_W-1:0] horizon;

  // A horizon of 0 is taken as 1. With RETAIN_AGE set, one past
  // 16 RETAIN_AGE - 15 ticks, the least age at which a span is released, is
  // taken as that, so an entry is back by the tick its spans age.
  logic [TICK_W-1:0] retain_span;

  assign retain_span = {cfg.retain_age - 1'b1, 4'd1};

  always_ff @(posedge clk) begin
    if (cfg.retain_age != '0 && (cfg.wheel_horizon == '0 || retain_span < cfg.wheel_horizon)) begin
      horizon <= retain_span;
    end else begin
      horizon <= (cfg.wheel_horizon == '0) ? TICK_W'(1) : cfg.wheel_horizon;
    end
  end

  hd_age_reach #(
      .PAYLOAD_W($bits(decision_t))
  ) u_reach (
      .clk        (clk),
      .rst_n      (rst_n),
      .tick_ns    (cfg.tick_ns),
      .in_valid   (reach_in_valid),
      .in_delta   (reach_delta),
      .in_payload (reach_in),
      .out_valid  (reach_out_valid),
      .out_ticks  (reach_ticks),
      .out_payload(reach_out)
  );

  assign due_ticks = reach_out.retain_due && reach_out.retain_ticks < reach_ticks ?
      reach_out.retain_ticks : reach_ticks;
  assign arm_ticks = (due_ticks < horizon) ? due_ticks : horizon;

  // ---------------------------------------------------------------------------
  // Tasks
  // ---------------------------------------------------------------------------

  logic               task_found;
  logic [VISIT_W-1:0] task_visit;
  logic               task_load;
  logic               task_drop;

  hd_prio_enc #(
      .N(VISITS)
  ) u_task (
      .request(task_pending),
      .index  (task_visit),
      .found  (task_found)
  );

  // A table clear withdraws the task on offer, because its flow may be found
  // again once the flow table's own clear has ended
  assign task_load = task_found && (!task_valid || task_ready) && !clear;
  assign task_drop = clear && task_valid && !task_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      task_valid <= 1'b0;
    end else if (task_load) begin
      task_valid <= 1'b1;
    end else if (task_ready) begin
      task_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (task_load) begin
      task_req <= '{
          kind: task_kind[task_visit],
          slot: visit_entry[task_visit].slot,
          flow_id: visit_entry[task_visit].flow_id,
          tag: HANDLE_W'(task_visit)
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_expiry_task   <= 1'b0;
      stat_renumber_task <= 1'b0;
    end else begin
      stat_expiry_task   <= task_valid && task_ready && task_req.kind == TASK_EXPIRY;
      stat_renumber_task <= task_valid && task_ready && task_req.kind == TASK_RENUMBER;
    end
  end

  // Outcomes that belong to this unit's tasks. They are registered as they
  // arrive, which keeps the ports off the visit registers.
  logic                       done_a;
  logic                       done_b;
  logic         [VISIT_W-1:0] done_a_visit;
  logic         [VISIT_W-1:0] done_b_visit;
  logic                       done_a_active;
  logic                       done_b_active;
  logic                       done_b_spans;
  hd_ret_done_t               done_b_ret;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_a <= 1'b0;
      done_b <= 1'b0;
    end else begin
      done_a <= done_ftab_valid &&
          (done_ftab.kind inside {TASK_EXPIRY, TASK_RENUMBER, TASK_RET_AGE}) &&
          (done_ftab.tag < HANDLE_W'(VISITS));
      done_b <= done_bind_valid &&
          (done_bind.kind inside {TASK_EXPIRY, TASK_RENUMBER, TASK_RET_AGE}) &&
          (done_bind.tag < HANDLE_W'(VISITS));
    end
  end

  // An outcome that arrives in the cycle of a clear hands over no spans
  always_ff @(posedge clk) begin
    done_a_visit <= VISIT_W'(done_ftab.tag);
    done_b_visit <= VISIT_W'(done_bind.tag);
    done_a_active <= done_ftab.found && done_ftab.flow_active;
    done_b_active <= done_bind.found && done_bind.flow_active;
    done_b_spans  <= done_bind.kind == TASK_RET_AGE && done_bind.found &&
        done_bind.ret.released != '0 && !clear;
    done_b_ret <= done_bind.ret;
  end

  // A control task that let go of spans hands them to the release queue,
  // and its visit arms only when they have gone out. In the cycle of a clear
  // an outcome hands over no spans and a finish is ignored, because the clear
  // drops every waiting release.
  logic released;

  assign released = done_b && done_b_spans && task_wait[done_b_visit] && !clear;
  assign capture_valid = released;
  assign capture_visit = done_b_visit;
  assign capture_entry = visit_entry[done_b_visit];
  assign capture_done = done_b_ret;

  // ---------------------------------------------------------------------------
  // Arms
  // ---------------------------------------------------------------------------

  // Notices wait in a FIFO with the tick they are placed at; a removal only
  // marks visits. An insert is placed by its state's timeout from the time
  // of the notice, which is never before the record's last time. A move is
  // placed at the next tick, where its visit finds the deadline, because the
  // moved record's last time is not in the notice.
  typedef struct packed {
    hd_timer_entry_t   entry;
    logic [TICK_W-1:0] base;
    logic [TICK_W-1:0] distance;
  } note_arm_t;

  localparam int TIMEOUTS = 4;

  logic                                 note_take;
  logic                                 note_arm;
  logic                                 queued_valid;
  logic                                 queued_ready;
  note_arm_t                            queued;
  logic                                 note_fifo_ready;
  note_arm_t                            note_in;
  logic      [TIMEOUTS-1:0][      31:0] state_timeout;
  logic      [TIMEOUTS-1:0][TICK_W-1:0] state_near;
  logic      [TIMEOUTS-1:0][TICK_W-1:0] state_far;
  logic      [TIMEOUTS-1:0][      31:0] state_gap;
  logic      [         1:0]             note_state;
  logic      [  TIME_W-1:0]             note_time;
  logic      [        32:0]             since_low;
  logic      [        31:0]             since_note_high;
  logic      [        31:0]             since_fire_high;
  logic      [  TICK_W-1:0]             since_position;
  logic      [        63:0]             since_fire;
  logic      [  TICK_W-1:0]             since_base;
  logic      [TIMEOUTS-1:0]             state_late;
  logic      [  TICK_W-1:0]             late_base;

  assign state_timeout = {
    cfg.timeout_udp, cfg.timeout_closed, cfg.timeout_closing, cfg.timeout_established
  };

  hd_age_span u_span (
      .clk    (clk),
      .rst_n  (rst_n),
      .timeout(state_timeout),
      .tick_ns(cfg.tick_ns),
      .horizon(horizon),
      .near   (state_near),
      .far    (state_far),
      .gap    (state_gap)
  );

  // The reference time is the end of the 1,024 ns unit of the notice, the
  // latest deadline base that the record's last time can give. Its distance
  // from the current tick's fire time is formed in two halves over two
  // cycles, compared with each state's gap in a third and registered with
  // the position, so a notice sees the pair three cycles old. The time is
  // registered once more ahead of the difference to keep the time port off
  // it. Both delays can only give an earlier reference and tick. A reference
  // more than two ticks past the fire time, which happens only with TICK_NS
  // below 1,024, places the entry early, and its visit then places it by
  // the deadline.
  always_ff @(posedge clk) begin
    note_time       <= time_ns | TIME_W'(10'h3FF);
    since_low       <= {1'b0, note_time[31:0]} - {1'b0, fire_time[31:0]};
    since_note_high <= note_time[TIME_W-1:32];
    since_fire_high <= fire_time[TIME_W-1:32];
    since_position  <= position;
    since_fire      <= {since_note_high - since_fire_high - 32'(since_low[32]), since_low[31:0]};
    since_base      <= since_position;
    late_base       <= since_base;
  end

  // A time since the fire below zero is taken as zero. A gap that changes
  // with its state's counts is never read stale, because the counts are 1
  // for the cycle after the change.
  always_ff @(posedge clk) begin
    for (int state = 0; state < TIMEOUTS; state++) begin
      state_late[state] <= !since_fire[63] &&
          ((since_fire[62:32] != '0) || (since_fire[31:0] > state_gap[state]));
    end
  end

  always_comb begin
    case (note.state)
      FLOW_ESTABLISHED:            note_state = 2'd0;
      FLOW_FIN_WAIT, FLOW_CLOSING: note_state = 2'd1;
      FLOW_UDP:                    note_state = 2'd3;
      default:                     note_state = 2'd2;
    endcase
  end

  always_comb begin
    note_in.entry    = '{flow_id: note.flow_id, spare: note.stamp, slot: note.slot};
    note_in.base     = late_base;
    note_in.distance = state_late[note_state] ? state_far[note_state] : state_near[note_state];
    if (note.kind == NOTE_MOVE) begin
      note_in.distance = TICK_W'(1);
    end
  end

  assign note_ready = rst_n && note_fifo_ready;
  assign note_take  = note_valid && note_ready;
  assign note_arm   = note_take && !clear && note.kind inside {NOTE_INSERT, NOTE_MOVE};

  hd_fifo #(
      .WIDTH($bits(note_arm_t)),
      .DEPTH(8)
  ) u_notes (
      .clk      (clk),
      .rst_n    (rst_n && !clear),
      .in_valid (note_arm),
      .in_ready (note_fifo_ready),
      .in_data  (note_in),
      .out_valid(queued_valid),
      .out_ready(queued_ready),
      .out_data (queued),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  logic               arm_found;
  logic [VISIT_W-1:0] arm_visit;
  logic               prefer_note;
  logic               pick_note;
  logic               arm_take;
  logic               hold_take;
  logic               hold_load;

  hd_prio_enc #(
      .N(VISITS)
  ) u_arm (
      .request(arm_pending),
      .index  (arm_visit),
      .found  (arm_found)
  );

  // Arm register

  // The picked visit arm waits in a register, which keeps the 64-way pick off
  // the wheel's head read. Its drop mark is read at the handshake, because a
  // notice can touch the slot while the arm waits.
  logic                          hold_valid;
  logic            [VISIT_W-1:0] hold_visit;
  logic            [ TICK_W-1:0] hold_base;
  logic            [ TICK_W-1:0] hold_distance;
  hd_timer_entry_t               hold_entry;

  assign hold_take = arm_take && !pick_note;
  assign hold_load = arm_found && (!hold_valid || hold_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else if (hold_load) begin
      hold_valid <= 1'b1;
    end else if (hold_take) begin
      hold_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_load) begin
      hold_visit    <= arm_visit;
      hold_base     <= visit_base[arm_visit];
      hold_distance <= visit_distance[arm_visit];
      hold_entry    <= visit_entry[arm_visit];
    end
  end

  // Notices and visits take turns
  assign pick_note = queued_valid && (prefer_note || !hold_valid);
  assign arm_valid = queued_valid || hold_valid;
  assign arm_take = arm_valid && arm_ready;
  assign queued_ready = arm_ready && pick_note;

  always_comb begin
    if (pick_note) begin
      arm_drop     = 1'b0;
      arm_base     = queued.base;
      arm_distance = queued.distance;
      arm_entry    = queued.entry;
    end else begin
      arm_drop     = disturbed[hold_visit];
      arm_base     = hold_base;
      arm_distance = hold_distance;
      arm_entry    = hold_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_note <= 1'b0;
    end else if (arm_take) begin
      prefer_note <= !pick_note;
    end
  end

  // ---------------------------------------------------------------------------
  // Visit state
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy         <= '0;
      key_ok       <= '0;
      disturbed    <= '0;
      task_pending <= '0;
      task_wait    <= '0;
      arm_pending  <= '0;
      release_wait <= '0;
    end else begin
      for (int visit = 0; visit < VISITS; visit++) begin
        // Notices touching the slot
        if (busy[visit] && note_take && (visit_entry[visit].slot == note.slot ||
            (note.kind == NOTE_MOVE && visit_entry[visit].slot == note.old_slot))) begin
          disturbed[visit] <= 1'b1;
        end
        if (clear) begin
          disturbed[visit] <= busy[visit];
        end

        if (key_seen && key_visit == VISIT_W'(visit)) begin
          key_ok[visit] <= key_match;
        end

        // Outcome of the record
        if (reach_out_valid && reach_out.visit == VISIT_W'(visit)) begin
          if (reach_out.stale || disturbed[visit] || clear) begin
            busy[visit] <= 1'b0;
          end else if (reach_out.expired || reach_out.renumber || reach_out.aged != '0) begin
            task_pending[visit] <= 1'b1;
          end else begin
            arm_pending[visit] <= 1'b1;
          end
        end

        if (task_load && task_visit == VISIT_W'(visit)) begin
          task_pending[visit] <= 1'b0;
          task_wait[visit]    <= 1'b1;
        end

        // Outcome of the task: re-arm at the next tick while the flow lives
        if ((done_a && done_a_visit == VISIT_W'(visit) && task_wait[visit]) ||
            (done_b && done_b_visit == VISIT_W'(visit) && task_wait[visit])) begin
          task_wait[visit] <= 1'b0;
          if (released && done_b_visit == VISIT_W'(visit)) begin
            release_wait[visit] <= 1'b1;
          end else if ((done_a && done_a_visit == VISIT_W'(visit)) ? done_a_active :
                       done_b_active) begin
            arm_pending[visit] <= 1'b1;
          end else begin
            busy[visit] <= 1'b0;
          end
        end

        if (finish_valid && !clear && finish_visit == VISIT_W'(visit) && release_wait[visit]) begin
          release_wait[visit] <= 1'b0;
          arm_pending[visit]  <= 1'b1;
        end

        // A table clear drops the queued releases, because the store frees
        // every page and retainer itself
        if (clear && release_wait[visit]) begin
          release_wait[visit] <= 1'b0;
          busy[visit]         <= 1'b0;
        end

        // A table clear drops the visits whose task has not gone out
        if (clear && task_pending[visit]) begin
          task_pending[visit] <= 1'b0;
          busy[visit]         <= 1'b0;
        end
        if (task_drop && task_req.tag == HANDLE_W'(visit)) begin
          task_wait[visit] <= 1'b0;
          busy[visit]      <= 1'b0;
        end

        if (hold_load && arm_visit == VISIT_W'(visit)) begin
          arm_pending[visit] <= 1'b0;
        end
        if (hold_take && hold_visit == VISIT_W'(visit)) begin
          busy[visit] <= 1'b0;
        end

        if (start && free_visit == VISIT_W'(visit)) begin
          busy[visit]      <= 1'b1;
          disturbed[visit] <= 1'b0;
          key_ok[visit]    <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int visit = 0; visit < VISITS; visit++) begin
      if (start && free_visit == VISIT_W'(visit)) begin
        visit_entry[visit] <= entry;
      end
      if (reach_out_valid && reach_out.visit == VISIT_W'(visit)) begin
        task_kind[visit] <= reach_out.expired ? TASK_EXPIRY :
            (reach_out.renumber ? TASK_RENUMBER : TASK_RET_AGE);
        visit_base[visit] <= reach_out.base;
        visit_distance[visit] <= arm_ticks;
        visit_aged[visit] <= reach_out.aged;
      end

      // A span task that let go of exactly the spans the visit found aged
      // keeps the visit's own arm, which already holds the expiry and the
      // other span. Any other outcome is judged again at the next tick.
      if ((done_a && done_a_visit == VISIT_W'(visit)) ||
          (done_b && done_b_visit == VISIT_W'(visit) &&
           !(released && done_b_ret.released == visit_aged[visit]))) begin
        visit_base[visit]     <= position;
        visit_distance[visit] <= TICK_W'(1);
      end
    end
  end

endmodule
