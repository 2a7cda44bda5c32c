// =============================================================================
// ftab_halfpipe.sv: half-open table ops back to back on few sets
// =============================================================================

// Operations go to four sets at up to one per cycle, so most of them meet an
// older write to their set still in the pipe. Every lookup result is checked
// against a model that applies the operations in order of acceptance. The
// sweep stays off (timeout 0).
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
  ftab_half_entry_t              op_entry;
  logic                          result_valid;
  logic                          result_hit;
  ftab_half_entry_t              result_entry;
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
      .op_entry      (op_entry),
      .sweep_time    ('0),
      .sweep_timeout (32'd0),
      .result_valid  (result_valid),
      .result_hit    (result_hit),
      .result_entry  (result_entry),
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
  int        errors = 0;
  int        compared = 0;
  int        hits = 0;
  int        dones = 0;
  int        stalls = 0;
  longint    cycle = 0;
  longint    last_write[SETS];
  int        near_writes[1:PIPE_DEPTH];

  function automatic int find_hit(int set, hd_key_t key);
    for (int way = 0; way < WAYS; way++) begin
      if (model[set][way].valid && (model[set][way].key == key)) return way;
    end
    return -1;
  endfunction

  // Way choice: own key, free way, oldest unanswered SYN, oldest way
  function automatic int target_of(int set, hd_key_t key);
    int victim = -1;
    int hit = find_hit(set, key);
    if (hit >= 0) return hit;
    for (int way = 0; way < WAYS; way++) begin
      if (!model[set][way].valid) return way;
    end
    for (int way = 0; way < WAYS; way++) begin
      if (model[set][way].state == FLOW_SYN_SENT &&
          (victim < 0 || model[set][way].rank > model[set][victim].rank)) begin
        victim = way;
      end
    end
    if (victim >= 0) return victim;
    for (int way = 0; way < WAYS; way++) begin
      if (model[set][way].rank == 2'd3) return way;
    end
    return 0;
  endfunction

  function automatic void apply(ftab_half_op_e kind, int set, ftab_half_entry_t entry);
    int hit;
    int target;
    expected_t result;
    case (kind)
      HALF_LOOKUP: begin
        hit = find_hit(set, entry.key);
        result.hit = hit >= 0;
        result.entry = (hit >= 0) ? model[set][hit] : '0;
        expected.push_back(result);
      end
      HALF_WRITE: begin
        target = target_of(set, entry.key);
        for (int way = 0; way < WAYS; way++) begin
          if (way != target && model[set][way].rank < model[set][target].rank) begin
            model[set][way].rank = model[set][way].rank + 2'd1;
          end
        end
        model[set][target] = entry;
        model[set][target].valid = 1'b1;
        model[set][target].rank = 2'd0;
      end
      HALF_DELETE: begin
        hit = find_hit(set, entry.key);
        if (hit >= 0) model[set][hit].valid = 1'b0;
      end
      default: begin
        for (int way = 0; way < WAYS; way++) begin
          model[set][way] = '0;
          model[set][way].rank = 2'(way);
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
        apply(op_kind, int'(op_set), op_entry);
        if (op_kind != HALF_LOOKUP) last_write[op_set] = cycle;
      end
      if (done_valid) dones++;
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
    entry.valid = 1'b1;
    entry.rank = 2'd0;
    entry.key = keys[set][$urandom_range(KEYS_PER_SET - 1)];
    entry.state = ($urandom_range(1) == 0) ? FLOW_SYN_SENT : FLOW_SYN_RCVD;
    return entry;
  endfunction

  task automatic issue(ftab_half_op_e kind, int set, ftab_half_entry_t entry);
    op_valid <= 1'b1;
    op_kind  <= kind;
    op_set   <= SET_BITS'(set);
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
        probe.key = keys[set][index];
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
