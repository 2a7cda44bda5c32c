// =============================================================================
// ftab_halfpipe.sv: half-open table ops back to back on few sets
// =============================================================================

// Operations go to four sets at up to one per cycle, so most of them meet an
// older write to their set still in the pipe. Every lookup and take result,
// retry-queue push and refusal is checked against a model that applies the
// operations in order of acceptance. The sweep stays off (timeout 0 and no
// load).
module ftab_halfpipe;
  import hd_pkg::*;
  import hd_ftab_pkg::*;

  localparam int SET_BITS = 2;
  localparam int SETS = 1 << SET_BITS;
  localparam int WAYS = HALF_OPEN_WAYS;
  localparam int KEYS_PER_SET = 6;
  localparam int OPERATIONS = 20000;
  localparam int PIPE_DEPTH = 5;

  logic                          clk = 1'b0;
  logic                          rst_n;
  logic                          op_valid;
  logic                          op_ready;
  ftab_half_op_e                 op_kind;
  ftab_half_req_e                op_requester;
  logic          [SET_BITS-1:0] op_set;
  logic          [         1:0] op_way;
  ftab_half_entry_t              op_entry;
  logic                          result_valid;
  logic                          result_hit;
  ftab_half_entry_t              result_entry;
  logic                          take_valid;
  logic                          take_hit;
  logic                          queue_valid;
  logic          [SET_BITS+1:0] queue_way;
  logic                          refused;
  logic                          done_valid;
  ftab_half_req_e                done_requester;

  always #5 clk = !clk;

  hd_ftab_half #(
      .SET_BITS(SET_BITS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .op_valid      (op_valid),
      .op_ready      (op_ready),
      .op_kind       (op_kind),
      .op_requester  (op_requester),
      .op_set        (op_set),
      .op_way        (op_way),
      .op_entry      (op_entry),
      .sweep_time    ('0),
      .sweep_timeout (32'd0),
      .load_number   ('0),
      .result_valid  (result_valid),
      .result_hit    (result_hit),
      .result_entry  (result_entry),
      .take_valid    (take_valid),
      .take_hit      (take_hit),
      .queue_valid   (queue_valid),
      .queue_way     (queue_way),
      .refused       (refused),
      .done_valid    (done_valid),
      .done_requester(done_requester)
  );

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------

  ftab_half_entry_t model    [SETS][WAYS];
  hd_key_t          keys     [SETS][KEYS_PER_SET];

  typedef struct {
    bit               hit;
    ftab_half_entry_t entry;
  } expected_t;

  expected_t expected[$];
  expected_t expected_take[$];
  int        expected_push[$];
  int        expected_refusals = 0;
  int        refusals = 0;
  int        pushes = 0;
  int        takes = 0;
  int        errors = 0;
  int        compared = 0;
  int        hits = 0;
  int        dones = 0;
  int        stalls = 0;
  longint    cycle = 0;
  longint    last_write[SETS];
  int        near_writes[1:PIPE_DEPTH];

  // Fields of a way: valid and rank in the key line, parked in the state line
  function automatic bit valid_of(int set, int way);
    return model[set][way].key_line.flags[KEY_LINE_VALID];
  endfunction

  function automatic int rank_of(int set, int way);
    return int'(model[set][way].key_line.timer_tick[1:0]);
  endfunction

  function automatic bit parked_of(int set, int way);
    return model[set][way].state_line.flags.parked;
  endfunction

  function automatic int find_hit(int set, hd_key_t key);
    for (int way = 0; way < WAYS; way++) begin
      if (valid_of(set, way) && (model[set][way].key_line.key == key)) return way;
    end
    return -1;
  endfunction

  // Way choice: own key, free way, oldest unanswered SYN, oldest handshake,
  // and none when all four are parked
  function automatic int target_of(int set, hd_key_t key);
    int victim = -1;
    int hit = find_hit(set, key);
    if (hit >= 0) return hit;
    for (int way = 0; way < WAYS; way++) begin
      if (!valid_of(set, way)) return way;
    end
    for (int way = 0; way < WAYS; way++) begin
      if (!parked_of(set, way) && model[set][way].state_line.state == FLOW_SYN_SENT &&
          (victim < 0 || rank_of(set, way) > rank_of(set, victim))) begin
        victim = way;
      end
    end
    if (victim >= 0) return victim;
    for (int way = 0; way < WAYS; way++) begin
      if (!parked_of(set, way) && (victim < 0 || rank_of(set, way) > rank_of(set, victim))) begin
        victim = way;
      end
    end
    return victim;
  endfunction

  function automatic void apply(ftab_half_op_e kind, int set, int op_way_index,
                               ftab_half_entry_t entry);
    int hit;
    int target;
    bit queued;
    expected_t result;
    case (kind)
      HALF_LOOKUP: begin
        hit = find_hit(set, entry.key_line.key);
        result.hit = hit >= 0;
        result.entry = (hit >= 0) ? model[set][hit] : '0;
        expected.push_back(result);
      end
      HALF_WRITE: begin
        target = target_of(set, entry.key_line.key);
        if (target < 0) begin
          expected_refusals++;
        end else begin
          for (int way = 0; way < WAYS; way++) begin
            if (way != target && rank_of(set, way) < rank_of(set, target)) begin
              model[set][way].key_line.timer_tick[1:0] = 2'(rank_of(set, way) + 1);
            end
          end
          queued = model[set][target].key_line.timer_tick[2];
          if (entry.state_line.flags.parked && !queued) begin
            expected_push.push_back(set * WAYS + target);
          end
          model[set][target] = entry;
          model[set][target].key_line.flags[KEY_LINE_VALID] = 1'b1;
          model[set][target].key_line.timer_tick[1:0] = 2'd0;
          model[set][target].key_line.timer_tick[2] = queued || entry.state_line.flags.parked;
        end
      end
      HALF_DELETE: begin
        hit = find_hit(set, entry.key_line.key);
        if (hit >= 0) model[set][hit].key_line.flags[KEY_LINE_VALID] = 1'b0;
      end
      HALF_TAKE: begin
        result.hit = valid_of(set, op_way_index) && parked_of(set, op_way_index);
        result.entry = model[set][op_way_index];
        expected_take.push_back(result);
        model[set][op_way_index].key_line.timer_tick[2] = 1'b0;
      end
      default: begin
        for (int way = 0; way < WAYS; way++) begin
          model[set][way] = '0;
          model[set][way].key_line.timer_tick[1:0] = 2'(way);
        end
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  longint    distance;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (op_valid && !op_ready) stalls++;
      if (op_valid && op_ready) begin
        distance = cycle - last_write[op_set];
        if (distance >= 1 && distance <= PIPE_DEPTH) near_writes[int'(distance)]++;
        apply(op_kind, int'(op_set), int'(op_way), op_entry);
        if (op_kind != HALF_LOOKUP) last_write[op_set] = cycle;
      end
      if (done_valid) dones++;
      if (refused) refusals++;
      if (queue_valid) begin
        pushes++;
        if (expected_push.size() == 0 || int'(queue_way) != expected_push[0]) begin
          if (errors < 10) $display("ERROR halfpipe: retry queue push of way %0d", queue_way);
          errors++;
        end
        if (expected_push.size() != 0) void'(expected_push.pop_front());
      end
      if (take_valid) begin
        expected_t want;
        takes++;
        if (expected_take.size() == 0) begin
          $display("ERROR halfpipe: take result with none expected");
          errors++;
        end else begin
          want = expected_take.pop_front();
          if (take_hit != want.hit || (want.hit && result_entry != want.entry)) begin
            if (errors < 10) begin
              $display("ERROR halfpipe: take %0d hit %0d, expected %0d, entry %s", takes, take_hit,
                       want.hit, (result_entry == want.entry) ? "equal" : "differs");
            end
            errors++;
          end
        end
      end
      if (result_valid) begin
        expected_t want;
        if (expected.size() == 0) begin
          $display("ERROR halfpipe: lookup result with none expected");
          errors++;
        end else begin
          want = expected.pop_front();
          compared++;
          if (want.hit) hits++;
          if (result_hit != want.hit || (want.hit && result_entry != want.entry)) begin
            if (errors < 10) begin
              $display("ERROR halfpipe: lookup %0d hit %0d, expected %0d, entry %s", compared,
                       result_hit, want.hit, (result_entry == want.entry) ? "equal" : "differs");
            end
            errors++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  function automatic ftab_half_entry_t random_entry(int set);
    ftab_half_entry_t entry;
    logic [$bits(ftab_half_entry_t)-1:0] bits;
    for (int word = 0; word < ($bits(bits) + 31) / 32; word++) bits[word*32+:32] = $urandom;
    entry = bits;
    entry.key_line.flags[KEY_LINE_VALID] = 1'b1;
    entry.key_line.timer_tick = '0;
    entry.key_line.key = keys[set][$urandom_range(KEYS_PER_SET - 1)];
    entry.state_line.load_number = '0;
    entry.state_line.flags.parked = $urandom_range(2) == 0;
    if (entry.state_line.flags.parked) begin
      entry.state_line.state = FLOW_ESTABLISHED;
    end else begin
      entry.state_line.state = ($urandom_range(1) == 0) ? FLOW_SYN_SENT : FLOW_SYN_RCVD;
    end
    return entry;
  endfunction

  task automatic issue(ftab_half_op_e kind, int set, ftab_half_entry_t entry);
    op_valid <= 1'b1;
    op_kind  <= kind;
    op_set   <= SET_BITS'(set);
    op_way   <= 2'($urandom);
    op_entry <= entry;
    @(posedge clk);
    while (!op_ready) @(posedge clk);
    op_valid <= 1'b0;
  endtask

  initial begin
    int                         pick;
    longint                     watchdog;
    ftab_half_entry_t           probe;
    logic [$bits(hd_key_t)-1:0] key_bits;
    for (int set = 0; set < SETS; set++) begin
      last_write[set] = -100;
      for (int index = 0; index < KEYS_PER_SET; index++) begin
        for (int word = 0; word < ($bits(key_bits) + 31) / 32; word++) begin
          key_bits[word*32+:32] = $urandom;
        end
        keys[set][index] = key_bits;
      end
    end
    for (int gap = 1; gap <= PIPE_DEPTH; gap++) near_writes[gap] = 0;
    op_valid     = 1'b0;
    op_kind      = HALF_LOOKUP;
    op_requester = HREQ_WBACK;
    op_set       = '0;
    op_way       = '0;
    op_entry     = '0;
    rst_n        = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int set = 0; set < SETS; set++) issue(HALF_CLEAR, set, '0);

    // Mixed operations, one per cycle or with short gaps
    for (int index = 0; index < OPERATIONS; index++) begin
      int set = $urandom_range(SETS - 1);
      pick = $urandom_range(9);
      if (pick < 4) begin
        issue(HALF_WRITE, set, random_entry(set));
      end else if (pick < 5) begin
        issue(HALF_TAKE, set, random_entry(set));
      end else if (pick < 6) begin
        issue(HALF_DELETE, set, random_entry(set));
      end else begin
        issue(HALF_LOOKUP, set, random_entry(set));
      end
      if ($urandom_range(3) == 0) repeat ($urandom_range(1, 5)) @(posedge clk);
    end

    // Every key of every set at the end
    for (int set = 0; set < SETS; set++) begin
      for (int index = 0; index < KEYS_PER_SET; index++) begin
        probe = '0;
        probe.key_line.key = keys[set][index];
        issue(HALF_LOOKUP, set, probe);
      end
    end

    watchdog = cycle + 1000;
    while (expected.size() != 0 && cycle < watchdog) @(posedge clk);
    repeat (10) @(posedge clk);

    $display("HALFPIPE: %0d lookups compared, %0d hits, %0d writes and deletes done", compared,
             hits, dones);
    $display("HALFPIPE: operations on a set written 1 to 5 cycles before: %0d %0d %0d %0d %0d",
             near_writes[1], near_writes[2], near_writes[3], near_writes[4], near_writes[5]);
    $display("HALFPIPE: %0d cycles an operation waited at the input", stalls);
    $display("HALFPIPE: %0d takes, %0d retry-queue pushes, %0d refusals", takes, pushes, refusals);
    if (expected_take.size() != 0 || expected_push.size() != 0) begin
      $display("ERROR halfpipe: %0d takes and %0d pushes never seen", expected_take.size(),
               expected_push.size());
      errors++;
    end
    if (refusals != expected_refusals) begin
      $display("ERROR halfpipe: %0d refusals, expected %0d", refusals, expected_refusals);
      errors++;
    end
    if (refusals == 0 || pushes == 0 || takes == 0) begin
      $display("ERROR halfpipe: a refusal, push or take was never reached");
      errors++;
    end
    if (expected.size() != 0) begin
      $display("ERROR halfpipe: %0d lookups never answered", expected.size());
      errors++;
    end
    for (int gap = 1; gap <= PIPE_DEPTH; gap++) begin
      if (near_writes[gap] == 0) begin
        $display("ERROR halfpipe: no operation followed a write to its set by %0d cycles", gap);
        errors++;
      end
    end
    if (stalls != 0) begin
      $display("ERROR halfpipe: operations waited %0d cycles at the input", stalls);
      errors++;
    end
    if (errors == 0) $display("RESULT: PASS ftab_halfpipe");
    else $display("RESULT: FAIL ftab_halfpipe %0d errors", errors);
    $finish;
  end

endmodule
