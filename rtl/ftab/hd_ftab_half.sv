// =============================================================================
// hd_ftab_half.sv: half-open table, four ways per set
// =============================================================================

// Every operation reads its set, compares the four keys and, for a write,
// delete or clear, writes the whole set back five cycles later. An operation
// on a set that an older one has not yet written takes the newer set from the
// stage ahead of it or from the write register as it moves down the pipe, so
// each one sees the writes of those before it without waiting.
//
// In cycles without an operation a sweep reads the next set, clears the
// handshake ways whose last time is older than the half-open timeout and
// brings ways of an older load number to the current one. An operation on a
// set that a sweep is still going to write is never held back. It cancels the
// sweep instead, so a way written after the sweep read its set is never
// changed on stale data, and that set waits for the next pass.
module hd_ftab_half #(
    parameter  int SET_BITS = 13,
    localparam int SETS     = 1 << SET_BITS
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               op_valid,
    output logic                                               op_ready,
    input  hd_ftab_pkg::ftab_half_op_e                         op_kind,
    input  hd_ftab_pkg::ftab_half_req_e                        op_requester,
    input  logic                          [      SET_BITS-1:0] op_set,
    input  logic                          [               1:0] op_way,
    input  hd_ftab_pkg::ftab_half_entry_t                      op_entry,
    input  logic                          [hd_pkg::TIME_W-1:0] sweep_time,
    input  logic                          [              31:0] sweep_timeout,
    input  logic                          [hd_pkg::LOAD_W-1:0] load_number,
    output logic                                               result_valid,
    output logic                                               result_hit,
    output hd_ftab_pkg::ftab_half_entry_t                      result_entry,
    output logic                                               take_valid,
    output logic                                               take_hit,
    output logic                                               queue_valid,
    output logic                          [      SET_BITS+1:0] queue_way,
    output logic                                               refused,
    output logic                                               done_valid,
    output hd_ftab_pkg::ftab_half_req_e                        done_requester
);
  import hd_pkg::*;
  import hd_ftab_pkg::*;

  localparam int WAYS = HALF_OPEN_WAYS;

  typedef ftab_half_entry_t [WAYS-1:0] half_row_t;

  typedef struct packed {
    ftab_half_op_e       kind;
    ftab_half_req_e      requester;
    logic [SET_BITS-1:0] set;
    logic [1:0]          way;
    ftab_half_entry_t    entry;
  } half_op_t;

  // Per-way fields kept in the key line
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [HALF_RANK_W-1:0] rank_of(ftab_half_entry_t entry);
    return entry.key_line.timer_tick[HALF_RANK_W-1:0];
  endfunction

  function automatic logic queued_of(ftab_half_entry_t entry);
    return entry.key_line.timer_tick[HALF_QUEUED_BIT];
  endfunction

  function automatic logic valid_of(ftab_half_entry_t entry);
    return entry.key_line.flags[KEY_LINE_VALID];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Input
  // ---------------------------------------------------------------------------

  logic                    stage0_valid;
  logic                    stage1_valid;
  logic                    stage2_valid;
  logic                    stage3_valid;
  half_op_t                stage0_op;
  half_op_t                stage1_op;
  half_op_t                stage2_op;
  half_op_t                stage3_op;
  half_op_t                input_op;
  logic                    accept;
  logic     [SET_BITS-1:0] sweep_set;
  logic                    sweep_hazard;
  logic                    sweep_issue;
  logic                    stage0_sweep;
  logic                    stage1_sweep;
  logic                    stage2_sweep;
  logic                    stage3_sweep;
  logic                    stage3_cancel;

  // Only the kind and set of an operation matter here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic writes_set(logic valid, half_op_t op, logic [SET_BITS-1:0] set);
    return valid && (op.kind != HALF_LOOKUP) && (op.set == set);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign input_op.kind = op_kind;
  assign input_op.requester = op_requester;
  assign input_op.set = op_valid ? op_set : sweep_set;
  assign input_op.way = op_way;
  assign input_op.entry = op_entry;

  assign op_ready = rst_n;
  assign accept = op_valid && op_ready;

  // ---------------------------------------------------------------------------
  // Sweep threshold and issue
  // ---------------------------------------------------------------------------

  localparam int HALF_W = TIME_W / 2;
  localparam int TIMEOUT_SHIFT = 10;

  logic [     TIME_W-1:0] timeout_ns;
  logic [       HALF_W:0] threshold_low;
  logic [     HALF_W-1:0] time_high;
  logic [     HALF_W-1:0] timeout_high;
  logic                   timeout_enable;
  logic [LAST_TIME_W-1:0] threshold_unit;
  logic                   sweep_armed;
  logic [       HALF_W:0] threshold_high;


  assign timeout_ns = TIME_W'(sweep_timeout) << TIMEOUT_SHIFT;

  // Threshold subtract in two halves
  always_ff @(posedge clk) begin
    threshold_low  <= {1'b0, sweep_time[HALF_W-1:0]} - {1'b0, timeout_ns[HALF_W-1:0]};
    time_high      <= sweep_time[TIME_W-1:HALF_W];
    timeout_high   <= timeout_ns[TIME_W-1:HALF_W];
    timeout_enable <= sweep_timeout != '0;
  end

  assign threshold_high = {1'b0, time_high} - {1'b0, timeout_high} - (HALF_W + 1)'(threshold_low[HALF_W]);

  // A time still below the timeout leaves the sweep off
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_armed <= 1'b0;
    end else begin
      sweep_armed <= timeout_enable && !threshold_high[HALF_W];
    end
  end

  // Only the units of 1,024 ns that a state line keeps are compared
  always_ff @(posedge clk) begin
    threshold_unit <= LAST_TIME_W'({threshold_high[HALF_W-1:0], threshold_low[HALF_W-1:0]} >>
                                   LAST_TIME_SHIFT);
  end

  assign sweep_hazard = writes_set(
      stage0_valid, stage0_op, sweep_set
  ) || writes_set(
      stage1_valid, stage1_op, sweep_set
  ) || writes_set(
      stage2_valid, stage2_op, sweep_set
  ) || writes_set(
      stage3_valid, stage3_op, sweep_set
  );
  // Renumbering passes after a load. The first pass starts wherever the
  // sweep stands, so three passes hold two whole ones.
  localparam int RENUMBER_PASSES = 3;

  logic [LOAD_W-1:0] pass_load;
  logic [       1:0] renumber_passes;
  logic              pass_end;

  assign pass_end = sweep_issue && (sweep_set == '1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_load       <= load_number;
      renumber_passes <= '0;
    end else if (load_number != pass_load) begin
      pass_load       <= load_number;
      renumber_passes <= 2'(RENUMBER_PASSES);
    end else if (pass_end && (renumber_passes != '0)) begin
      renumber_passes <= renumber_passes - 2'd1;
    end
  end

  // The sweep runs in idle cycles while removals are armed or a load's
  // renumbering passes are due
  assign sweep_issue = rst_n && (sweep_armed || (renumber_passes != '0)) && !op_valid &&
      !sweep_hazard;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_set <= '0;
    end else if (sweep_issue) begin
      sweep_set <= sweep_set + SET_BITS'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------

  half_row_t                read_row;
  half_row_t                forward_row;
  logic                     forward_hit;
  half_row_t                stage2_row;
  half_row_t                stage3_row;
  half_row_t                stage2_next;
  half_row_t                stage3_next;
  logic      [    WAYS-1:0] match;
  logic                     write_enable;
  logic      [    WAYS-1:0] way_write;
  half_row_t                new_row;
  logic                     write_valid;
  logic      [    WAYS-1:0] way_write_valid;
  logic      [SET_BITS-1:0] write_set;
  half_row_t                write_row;

  // The operation is registered before the read, and the new set before the
  // write, because the set address, read enable and row reach thousands of
  // macro pins. Stage 0 holds its operation without an enable to keep the
  // acceptance off those registers.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage0_valid <= 1'b0;
      stage1_valid <= 1'b0;
      stage2_valid <= 1'b0;
      stage3_valid <= 1'b0;
    end else begin
      stage0_valid <= accept;
      stage1_valid <= stage0_valid;
      stage2_valid <= stage1_valid;
      stage3_valid <= stage2_valid;
    end
  end

  // Sweeps cancelled by a later operation on their set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage0_sweep <= 1'b0;
      stage1_sweep <= 1'b0;
      stage2_sweep <= 1'b0;
      stage3_sweep <= 1'b0;
    end else begin
      stage0_sweep <= sweep_issue;
      stage1_sweep <= stage0_sweep && !(accept && (op_set == stage0_op.set));
      stage2_sweep <= stage1_sweep && !(accept && (op_set == stage1_op.set));
      stage3_sweep <= stage2_sweep && !(accept && (op_set == stage2_op.set));
    end
  end

  assign stage3_cancel = accept && (op_set == stage3_op.set);

  // Row forwarding, newest write first. Stage 1 takes the write reaching
  // the RAM in its own cycle or in the read cycle. Stage 2 takes the new set
  // of stage 3 or the write reaching the RAM in its cycle.
  always_comb begin
    stage2_next = read_row;
    if (write_valid && (write_set == stage1_op.set)) begin
      stage2_next = write_row;
    end else if (forward_hit) begin
      stage2_next = forward_row;
    end
    stage3_next = stage2_row;
    if (write_enable && (stage3_op.set == stage2_op.set)) begin
      stage3_next = new_row;
    end else if (write_valid && (write_set == stage2_op.set)) begin
      stage3_next = write_row;
    end
  end

  always_ff @(posedge clk) begin
    stage0_op  <= input_op;
    stage1_op  <= stage0_op;
    stage2_op  <= stage1_op;
    stage2_row <= stage2_next;
    stage3_op  <= stage2_op;
    stage3_row <= stage3_next;
  end

  // ---------------------------------------------------------------------------
  // Expiry and renumbering
  // ---------------------------------------------------------------------------

  // The last time is kept in units of 1,024 ns and taken at the end of its
  // unit, so a way has expired when its unit lies below the threshold's. The
  // 40-bit difference is split into halves here, and the borrow is applied
  // in the next stage.
  localparam int UNIT_W = LAST_TIME_W;
  localparam int UNIT_HALF = UNIT_W / 2;

  logic [  WAYS-1:0][UNIT_HALF:0] low_diff;
  logic [  WAYS-1:0]              low_zero;
  logic [  WAYS-1:0]              high_zero;
  logic [  WAYS-1:0]              high_one;
  logic [  WAYS-1:0]              high_negative;
  logic [  WAYS-1:0]              high_next_negative;
  logic [  WAYS-1:0]              renumber_next;
  logic [  WAYS-1:0]              stage3_borrow;
  logic [  WAYS-1:0]              stage3_low_zero;
  logic [  WAYS-1:0]              stage3_high_zero;
  logic [  WAYS-1:0]              stage3_high_one;
  logic [  WAYS-1:0]              stage3_high_negative;
  logic [  WAYS-1:0]              stage3_high_next_negative;
  logic [  WAYS-1:0]              stage3_renumber;
  logic                           stage3_armed;
  logic [LOAD_W-1:0]              stage3_load;
  logic [  WAYS-1:0]              expired;
  logic [  WAYS-1:0]              renumber;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      logic [UNIT_HALF-1:0] high_diff;
      logic [UNIT_HALF-1:0] high_next;
      high_diff = threshold_unit[UNIT_W-1:UNIT_HALF] -
          stage2_row[way].state_line.last_time[UNIT_W-1:UNIT_HALF];
      high_next = high_diff - UNIT_HALF'(1);
      low_diff[way] = {1'b0, threshold_unit[UNIT_HALF-1:0]} -
          {1'b0, stage2_row[way].state_line.last_time[UNIT_HALF-1:0]};
      low_zero[way] = low_diff[way][UNIT_HALF-1:0] == '0;
      high_zero[way] = high_diff == '0;
      high_one[way] = high_diff == UNIT_HALF'(1);
      high_negative[way] = high_diff[UNIT_HALF-1];
      high_next_negative[way] = high_next[UNIT_HALF-1];
      renumber_next[way] = valid_of(stage2_row[way]) &&
          (stage2_row[way].state_line.load_number != load_number);
    end
  end

  always_ff @(posedge clk) begin
    for (int way = 0; way < WAYS; way++) begin
      stage3_borrow[way] <= low_diff[way][UNIT_HALF];
    end
    stage3_low_zero           <= low_zero;
    stage3_high_zero          <= high_zero;
    stage3_high_one           <= high_one;
    stage3_high_negative      <= high_negative;
    stage3_high_next_negative <= high_next_negative;
    stage3_renumber           <= renumber_next;
    stage3_armed              <= sweep_armed;
    stage3_load               <= load_number;
  end

  // A difference of zero or below keeps the way. Parked ways wait for their
  // retries and never expire.
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      logic negative;
      logic zero;
      negative = stage3_borrow[way] ? stage3_high_next_negative[way] : stage3_high_negative[way];
      zero = stage3_low_zero[way] && (stage3_borrow[way] ? stage3_high_one[way] :
                                                           stage3_high_zero[way]);
      expired[way] = stage3_armed && valid_of(stage3_row[way]) && !half_parked(stage3_row[way]) &&
          !negative && !zero;
      renumber[way] = stage3_renumber[way] && !expired[way];
    end
  end

  // Key compare on the forwarded set
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      match[way] = valid_of(stage3_row[way]) &&
          (stage3_row[way].key_line.key == stage3_op.entry.key_line.key);
    end
  end

  // ---------------------------------------------------------------------------
  // Way choice and new set
  // ---------------------------------------------------------------------------

  logic [     1:0] hit_way;
  logic            hit;
  logic [WAYS-1:0] free_ways;
  logic [     1:0] free_way;
  logic            free_found;
  logic [WAYS-1:0] syn_only_ways;
  logic [WAYS-1:0] handshake_ways;
  logic [WAYS-1:0] syn_victims;
  logic [WAYS-1:0] handshake_victims;
  logic [     1:0] syn_victim;
  logic            syn_found;
  logic [     1:0] handshake_victim;
  logic            handshake_found;
  logic [     1:0] target_way;
  logic            target_found;
  logic            write_parked;
  logic            queue_push;

  hd_prio_enc #(
      .N(WAYS)
  ) u_hit (
      .request(match),
      .index  (hit_way),
      .found  (hit)
  );

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      free_ways[way] = !valid_of(stage3_row[way]);
      handshake_ways[way] = !half_parked(stage3_row[way]);
      syn_only_ways[way]  = handshake_ways[way] && (stage3_row[way].state_line.state == FLOW_SYN_SENT);
    end
  end

  // A SYN flood fills sets with unanswered entries, so the oldest of those
  // goes first and an answered handshake stays until its ACK. A parked way
  // is never replaced.
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      syn_victims[way]       = syn_only_ways[way];
      handshake_victims[way] = handshake_ways[way];
      for (int other = 0; other < WAYS; other++) begin
        if (other != way && rank_of(stage3_row[other]) > rank_of(stage3_row[way])) begin
          if (syn_only_ways[other]) begin
            syn_victims[way] = 1'b0;
          end
          if (handshake_ways[other]) begin
            handshake_victims[way] = 1'b0;
          end
        end
      end
    end
  end

  hd_prio_enc #(
      .N(WAYS)
  ) u_syn_victim (
      .request(syn_victims),
      .index  (syn_victim),
      .found  (syn_found)
  );

  hd_prio_enc #(
      .N(WAYS)
  ) u_handshake_victim (
      .request(handshake_victims),
      .index  (handshake_victim),
      .found  (handshake_found)
  );

  hd_prio_enc #(
      .N(WAYS)
  ) u_free (
      .request(free_ways),
      .index  (free_way),
      .found  (free_found)
  );

  always_comb begin
    target_found = 1'b1;
    if (hit) begin
      target_way = hit_way;
    end else if (free_found) begin
      target_way = free_way;
    end else if (syn_found) begin
      target_way = syn_victim;
    end else if (handshake_found) begin
      target_way = handshake_victim;
    end else begin
      target_way   = '0;
      target_found = 1'b0;
    end
  end

  // A parked context is queued for its retry unless its way already waits
  assign write_parked = half_parked(stage3_op.entry);
  assign queue_push = stage3_valid && !stage3_sweep && (stage3_op.kind == HALF_WRITE) &&
      target_found && write_parked && !queued_of(
      stage3_row[target_way]
  );

  // A write makes its way the newest and ages the ways that were newer. The
  // retry mark belongs to the way and survives every write but a take. Only
  // the ways that change are written.
  always_comb begin
    new_row      = stage3_row;
    write_enable = 1'b0;
    way_write    = '0;
    if (stage3_sweep) begin
      write_enable = !stage3_cancel && ((expired | renumber) != '0);
      way_write    = expired | renumber;
      for (int way = 0; way < WAYS; way++) begin
        if (expired[way]) begin
          new_row[way].key_line.flags[KEY_LINE_VALID] = 1'b0;
        end
        if (renumber[way]) begin
          new_row[way].state_line.load_number = stage3_load;
          new_row[way].state_line.dir0.astate = '0;
          new_row[way].state_line.dir1.astate = '0;
        end
      end
    end else begin
      case (stage3_op.kind)
        HALF_WRITE: begin
          write_enable = stage3_valid && target_found;
          for (int way = 0; way < WAYS; way++) begin
            if (2'(way) == target_way) begin
              way_write[way] = 1'b1;
              new_row[way] = stage3_op.entry;
              new_row[way].key_line.flags[KEY_LINE_VALID] = 1'b1;
              new_row[way].key_line.timer_tick[HALF_RANK_W-1:0] = '0;
              new_row[way].key_line.timer_tick[HALF_QUEUED_BIT] = queued_of(stage3_row[way]) ||
                  write_parked;
            end else if (rank_of(stage3_row[way]) < rank_of(stage3_row[target_way])) begin
              way_write[way] = 1'b1;
              new_row[way].key_line.timer_tick[HALF_RANK_W-1:0] = rank_of(stage3_row[way]) + 2'd1;
            end
          end
        end
        HALF_DELETE: begin
          write_enable = stage3_valid && hit;
          way_write[hit_way] = 1'b1;
          if (hit) begin
            new_row[hit_way].key_line.flags[KEY_LINE_VALID] = 1'b0;
          end
        end
        HALF_TAKE: begin
          write_enable = stage3_valid;
          way_write[stage3_op.way] = 1'b1;
          new_row[stage3_op.way].key_line.timer_tick[HALF_QUEUED_BIT] = 1'b0;
        end
        HALF_CLEAR: begin
          write_enable = stage3_valid;
          way_write    = '1;
          for (int way = 0; way < WAYS; way++) begin
            new_row[way] = '0;
            new_row[way].key_line.timer_tick[HALF_RANK_W-1:0] = 2'(way);
          end
        end
        default: begin
          write_enable = 1'b0;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      take_valid   <= 1'b0;
      queue_valid  <= 1'b0;
      refused      <= 1'b0;
      done_valid   <= 1'b0;
    end else begin
      result_valid <= stage3_valid && (stage3_op.kind == HALF_LOOKUP);
      take_valid   <= stage3_valid && (stage3_op.kind == HALF_TAKE);
      queue_valid  <= queue_push;
      refused      <= stage3_valid && (stage3_op.kind == HALF_WRITE) && !target_found;
      done_valid   <= stage3_valid && !(stage3_op.kind inside {HALF_LOOKUP, HALF_TAKE});
    end
  end

  logic [1:0] result_way;

  assign result_way = (stage3_op.kind == HALF_TAKE) ? stage3_op.way : hit_way;

  always_ff @(posedge clk) begin
    result_hit     <= hit;
    result_entry   <= stage3_row[result_way];
    take_hit       <= valid_of(stage3_row[stage3_op.way]) && half_parked(stage3_row[stage3_op.way]);
    queue_way      <= {stage3_op.set, target_way};
    done_requester <= stage3_op.requester;
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid     <= 1'b0;
      way_write_valid <= '0;
    end else begin
      write_valid     <= write_enable;
      way_write_valid <= write_enable ? way_write : '0;
    end
  end

  always_ff @(posedge clk) begin
    write_set <= stage3_op.set;
    write_row <= new_row;
  end

  // Forwarding of the write made in the cycle of the read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_hit <= 1'b0;
    end else begin
      forward_hit <= write_valid && (write_set == stage0_op.set);
    end
  end

  always_ff @(posedge clk) begin
    forward_row <= write_row;
  end

  // One RAM per way, each written only when its way changes. A write enable
  // then reaches a quarter of the macros of a row, where one enable for the
  // whole row drove 64 macro pins from a single gate.
  for (genvar way = 0; way < WAYS; way++) begin : g_way
    hd_ram_1r1w #(
        .WIDTH(HALF_ENTRY_W),
        .DEPTH(SETS)
    ) u_sets (
        .clk          (clk),
        .write_enable (way_write_valid[way]),
        .write_address(write_set),
        .write_data   (write_row[way]),
        .read_enable  (stage0_valid || stage0_sweep),
        .read_address (stage0_op.set),
        .read_data    (read_row[way])
    );
  end

endmodule
