// =============================================================================
// tb_mem_env.sv: hd_mem testbench with clients, HBM model and scoreboard
// =============================================================================

// The scoreboard keeps every version of every line that a write has made,
// in accept order. A read must return, for each line, a version no older
// than the newest one at its accept and no newer than the newest one at its
// response. Writes accepted in a cycle come before reads accepted in it.
module tb_mem_env #(
    parameter int TEST = 0,
    parameter int SEED = 1
);
  import hd_pkg::*;
  import tb_mem_pkg::*;

  localparam realtime PERIOD = 2.353ns;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(PERIOD / 2) clk = !clk;

  // ---------------------------------------------------------------------------
  // Design and HBM model
  // ---------------------------------------------------------------------------

  hd_mem_if port_if[CLIENTS] ();
  hd_axi_if hbm_if ();

  logic       read_error;
  logic       read_poisoned;
  logic       write_error;
  logic [7:0] poisoned_count;
  logic       hbm_read;
  logic       hbm_write;
  logic [7:0] reads_outstanding;

  hd_mem u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx              (port_if[0]),
      .flow_table       (port_if[1]),
      .wb               (port_if[2]),
      .seg              (port_if[3]),
      .timer            (port_if[4]),
      .hbm              (hbm_if),
      .read_error       (read_error),
      .read_poisoned    (read_poisoned),
      .write_error      (write_error),
      .poisoned_count   (poisoned_count),
      .hbm_read         (hbm_read),
      .hbm_write        (hbm_write),
      .reads_outstanding(reads_outstanding)
  );

  tb_mem_slave #(
      .SEED(SEED)
  ) u_slave (
      .clk  (clk),
      .rst_n(rst_n),
      .axi  (hbm_if)
  );

  // ---------------------------------------------------------------------------
  // Client signals as arrays
  // ---------------------------------------------------------------------------

  logic        [CLIENTS-1:0] req_valid;
  hd_mem_req_t [CLIENTS-1:0] req;
  logic        [CLIENTS-1:0] req_ready;
  logic        [CLIENTS-1:0] rsp_valid;
  hd_mem_rsp_t [CLIENTS-1:0] rsp;
  logic        [CLIENTS-1:0] rsp_ready;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_port
    assign port_if[c].req_valid = req_valid[c];
    assign port_if[c].req = req[c];
    assign req_ready[c] = port_if[c].req_ready;
    assign rsp_valid[c] = port_if[c].rsp_valid;
    assign rsp[c] = port_if[c].rsp;
    assign port_if[c].rsp_ready = rsp_ready[c];
  end

  // The arbiters' side of the request slices. A netlist run has no such
  // names and counts the grants at the client ports, one slice earlier.
  logic        [CLIENTS-1:0] arb_valid;
  hd_mem_req_t [CLIENTS-1:0] arb_req;
  logic        [CLIENTS-1:0] arb_ready;

`ifndef HD_ROUTED_NETLIST
  assign arb_valid = u_dut.req_valid;
  assign arb_req   = u_dut.req;
  assign arb_ready = u_dut.req_ready;
`else
  assign arb_valid = req_valid;
  assign arb_req   = req;
  assign arb_ready = req_ready;
`endif

  // ---------------------------------------------------------------------------
  // Scoreboard state
  // ---------------------------------------------------------------------------

  typedef struct {
    bit     busy;
    longint line;
    int     lines;
    int     first_version[4];
    int     received;
    int     expect_error;
    bit     done;
    bit     error[4];
    line_t  data[4];
    longint accept_cycle;
    longint done_cycle;
    longint serial;
  } read_record_t;

  typedef struct {
    bit                    busy;
    longint                line;
    int                    expect_error;
    bit                    done;
    bit                    error;
    longint                accept_cycle;
    longint                done_cycle;
    int                    version;
    logic [LINE_BYTES-1:0] strobe;
  } write_record_t;

  line_t         versions                [longint] [   $];
  hd_mem_req_t   send_queue              [CLIENTS] [   $];
  read_record_t  reads                   [CLIENTS] [TAGS];
  write_record_t writes                  [CLIENTS] [TAGS];
  int            gap_percent             [CLIENTS];
  int            ready_percent           [CLIENTS];

  longint        cycle;
  int            errors;
  int            read_checks;
  int            write_checks;
  int            read_errors_seen;
  int            write_errors_seen;
  int            hbm_reads;
  int            hbm_writes;
  int            accepted_writes;
  int            accepted_reads;
  int            watchdog_limit = 400000;
  int            peak_reads_outstanding;
  int            read_error_pulses;
  int            read_poisoned_pulses;
  int            write_error_pulses;

  // Finished reads by serial number, which a tag does not outlive
  longint        read_serial;
  line_t         finished_data           [longint] [4];
  longint        finished_accept         [longint];

  // Context reads by line, for the delivery order check
  longint        ctx_done_cycle          [longint];
  longint        ctx_accept_cycle        [longint];

  // Grant order for the share check
  int            write_grants            [CLIENTS];
  int            read_grants             [CLIENTS];
  int            write_streak;
  int            read_streak;
  int            max_write_streak;
  int            max_read_streak;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic line_t latest(longint line);
    if (!versions.exists(line)) begin
      versions[line].push_back(u_slave.initial_line(line));
    end
    return versions[line][versions[line].size()-1];
  endfunction

  function automatic int version_count(longint line);
    void'(latest(line));
    return versions[line].size();
  endfunction

  // ---------------------------------------------------------------------------
  // Requests from the tests
  // ---------------------------------------------------------------------------

  function automatic int free_tag(int client, bit write);
    int start;
    start = int'($urandom_range(TAGS - 1));
    for (int k = 0; k < TAGS; k++) begin
      int tag;
      tag = (start + k) % TAGS;
      if (write ? !writes[client][tag].busy : !reads[client][tag].busy) begin
        return tag;
      end
    end
    return -1;
  endfunction

  task automatic send_write(input int client, input longint line, input line_t data,
                            input logic [LINE_BYTES-1:0] strobe, input int expect_error,
                            output int tag);
    hd_mem_req_t request;
    tag = free_tag(client, 1'b1);
    while (tag < 0) begin
      @(posedge clk);
      tag = free_tag(client, 1'b1);
    end
    writes[client][tag] = '{busy: 1'b1, line: line, expect_error: expect_error, default: 0};
    request = '0;
    request.write = 1'b1;
    request.line = HBM_LINE_ADDR_W'(line);
    request.tag = TAG_W'(tag);
    request.strobe = strobe;
    request.data = data;
    send_queue[client].push_back(request);
  endtask

  task automatic send_read(input int client, input longint line, input int lines,
                           input int expect_error, output int tag);
    hd_mem_req_t request;
    tag = free_tag(client, 1'b0);
    while (tag < 0) begin
      @(posedge clk);
      tag = free_tag(client, 1'b0);
    end
    reads[client][tag].busy = 1'b1;
    reads[client][tag].line = line;
    reads[client][tag].lines = lines;
    reads[client][tag].received = 0;
    reads[client][tag].expect_error = expect_error;
    reads[client][tag].done = 1'b0;
    reads[client][tag].accept_cycle = 0;
    reads[client][tag].serial = ++read_serial;
    request = '0;
    request.line = HBM_LINE_ADDR_W'(line);
    request.lines_minus_one = 2'(lines - 1);
    request.tag = TAG_W'(tag);
    request.group_last = 1'b1;
    send_queue[client].push_back(request);
  endtask

  function automatic bit idle();
    for (int c = 0; c < CLIENTS; c++) begin
      if (send_queue[c].size() != 0 || req_valid[c]) begin
        return 1'b0;
      end
      for (int t = 0; t < TAGS; t++) begin
        if ((reads[c][t].busy && !reads[c][t].done) || (writes[c][t].busy && !writes[c][t].done)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  task automatic wait_idle();
    while (!idle() || u_slave.busy()) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic wait_read(input int client, input int tag);
    while (!reads[client][tag].done) begin
      @(posedge clk);
    end
  endtask

  task automatic wait_write(input int client, input int tag);
    while (!writes[client][tag].done) begin
      @(posedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Accept, respond and drive, once per cycle
  // ---------------------------------------------------------------------------

  function automatic void accept_write(int client, hd_mem_req_t request);
    line_t value;
    value = latest(longint'(request.line));
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (request.strobe[b]) begin
        value[8*b+:8] = request.data[8*b+:8];
      end
    end
    versions[longint'(request.line)].push_back(value);
    writes[client][request.tag].accept_cycle = cycle;
    writes[client][request.tag].version = versions[longint'(request.line)].size() - 1;
    writes[client][request.tag].strobe = request.strobe;
    accepted_writes++;
  endfunction

  function automatic void accept_read(int client, hd_mem_req_t request);
    for (int k = 0; k <= int'(request.lines_minus_one); k++) begin
      reads[client][request.tag].first_version[k] = version_count(longint'(request.line) + k) - 1;
    end
    reads[client][request.tag].accept_cycle = cycle;
    accepted_reads++;
  endfunction

  function automatic void check_read(int client, hd_mem_rsp_t response);
    longint line;
    int tag;
    int index;
    bit found;
    tag   = int'(response.tag);
    index = int'(response.index);
    if (!reads[client][tag].busy || reads[client][tag].accept_cycle == 0) begin
      fail($sformatf("client %0d: read response for idle tag %0d", client, tag));
      return;
    end
    if (index != reads[client][tag].received) begin
      fail($sformatf(
           "client %0d tag %0d: line %0d came as line %0d",
           client,
           tag,
           reads[client][tag].received,
           index
           ));
    end
    if (response.last != (index == reads[client][tag].lines - 1)) begin
      fail($sformatf("client %0d tag %0d: wrong last flag on line %0d", client, tag, index));
    end
    line = reads[client][tag].line + index;
    reads[client][tag].error[index] = response.error;
    reads[client][tag].data[index] = response.data;
    if (response.error) begin
      read_errors_seen++;
      if (reads[client][tag].expect_error == 0) begin
        fail($sformatf("client %0d tag %0d: unexpected read error on line %0h", client, tag, line));
      end
    end else begin
      if (reads[client][tag].expect_error == 1) begin
        fail($sformatf("client %0d tag %0d: missing read error on line %0h", client, tag, line));
      end
      found = 1'b0;
      void'(latest(line));
      for (int v = reads[client][tag].first_version[index]; v < versions[line].size(); v++) begin
        if (versions[line][v] == response.data) begin
          found = 1'b1;
        end
      end
      if (!found) begin
        fail($sformatf(
             "client %0d tag %0d: line %0h holds data older than the read or never written",
             client,
             tag,
             line
             ));
      end
      read_checks++;
    end
    reads[client][tag].received++;
    if (response.last) begin
      reads[client][tag].done = 1'b1;
      reads[client][tag].busy = 1'b0;
      reads[client][tag].done_cycle = cycle;
      finished_data[reads[client][tag].serial] = reads[client][tag].data;
      finished_accept[reads[client][tag].serial] = reads[client][tag].accept_cycle;
      if (client == CLIENT_CTX) begin
        ctx_done_cycle[reads[client][tag].line]   = cycle;
        ctx_accept_cycle[reads[client][tag].line] = reads[client][tag].accept_cycle;
      end
    end
  endfunction

  // A successful response comes only once HBM holds the write's bytes, or
  // bytes of a later write to the line
  function automatic void check_written(int client, int tag);
    longint line;
    line_t  memory;
    line   = writes[client][tag].line;
    memory = u_slave.peek(line);
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (writes[client][tag].strobe[b]) begin
        bit found;
        found = 1'b0;
        for (int v = writes[client][tag].version; v < versions[line].size(); v++) begin
          if (versions[line][v][8*b+:8] == memory[8*b+:8]) begin
            found = 1'b1;
          end
        end
        if (!found) begin
          fail($sformatf(
               "client %0d tag %0d: write response before byte %0d of line %0h was written",
               client,
               tag,
               b,
               line
               ));
          return;
        end
      end
    end
  endfunction

  function automatic void check_write(int client, hd_mem_rsp_t response);
    int tag;
    tag = int'(response.tag);
    if (!writes[client][tag].busy || writes[client][tag].accept_cycle == 0) begin
      fail($sformatf("client %0d: write response for idle tag %0d", client, tag));
      return;
    end
    if (!response.last || response.index != '0) begin
      fail($sformatf("client %0d tag %0d: write response not a single last line", client, tag));
    end
    if (writes[client][tag].expect_error >= 0 &&
        response.error != writes[client][tag].expect_error[0]) begin
      fail($sformatf(
           "client %0d tag %0d: write error %0d, expected %0d",
           client,
           tag,
           response.error,
           writes[client][tag].expect_error
           ));
    end
    if (response.error) begin
      write_errors_seen++;
    end else begin
      check_written(client, tag);
    end
    writes[client][tag].error = response.error;
    writes[client][tag].done = 1'b1;
    writes[client][tag].busy = 1'b0;
    writes[client][tag].done_cycle = cycle;
    write_checks++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= '0;
      rsp_ready <= '0;
    end else begin
      bit low_waiting;
      bit urgent_granted;
      bit low_granted;
      cycle++;

      // Writes of this cycle, then its reads
      for (int c = 0; c < CLIENTS; c++) begin
        if (req_valid[c] && req_ready[c] && req[c].write) begin
          accept_write(c, req[c]);
          void'(send_queue[c].pop_front());
        end
      end
      for (int c = 0; c < CLIENTS; c++) begin
        if (req_valid[c] && req_ready[c] && !req[c].write) begin
          accept_read(c, req[c]);
          void'(send_queue[c].pop_front());
        end
      end

      // No more than SHARE - 1 context grants in a row while the others wait,
      // counted at the arbiters behind the request slices
      low_waiting = 1'b0;
      urgent_granted = 1'b0;
      low_granted = 1'b0;
      for (int c = 0; c < CLIENTS; c++) begin
        if (arb_valid[c] && arb_req[c].write) begin
          if (c >= 3 && !(arb_ready[c])) low_waiting = 1'b1;
          if (c < 3 && arb_ready[c]) urgent_granted = 1'b1;
          if (c >= 3 && arb_ready[c]) low_granted = 1'b1;
          if (arb_ready[c]) write_grants[c]++;
        end
      end
      if (low_granted) write_streak = 0;
`ifndef HD_ROUTED_NETLIST
      else if (urgent_granted && low_waiting && u_dut.space_ok) write_streak++;
`else
      // A write grant needs space, so the netlist run counts without the flag
      else if (urgent_granted && low_waiting) write_streak++;
`endif
      if (write_streak > max_write_streak) max_write_streak = write_streak;
      low_waiting = 1'b0;
      urgent_granted = 1'b0;
      low_granted = 1'b0;
      for (int c = 0; c < CLIENTS; c++) begin
        if (arb_valid[c] && !arb_req[c].write) begin
          if (c >= 3 && !(arb_ready[c])) low_waiting = 1'b1;
          if (c < 3 && arb_ready[c]) urgent_granted = 1'b1;
          if (c >= 3 && arb_ready[c]) low_granted = 1'b1;
          if (arb_ready[c]) read_grants[c]++;
        end
      end
`ifndef HD_ROUTED_NETLIST
      if (low_granted) read_streak = 0;
      else if (urgent_granted && low_waiting && u_dut.pool_free[1]) read_streak++;
      if (read_streak > max_read_streak) max_read_streak = read_streak;
`endif

      // Responses
      for (int c = 0; c < CLIENTS; c++) begin
        if (rsp_valid[c] && rsp_ready[c]) begin
          if (rsp[c].write) begin
            check_write(c, rsp[c]);
          end else begin
            check_read(c, rsp[c]);
          end
        end
      end

      if (hbm_read) hbm_reads++;
      if (hbm_write) hbm_writes++;
      if (int'(reads_outstanding) > peak_reads_outstanding) begin
        peak_reads_outstanding = int'(reads_outstanding);
      end

      // Drive the next cycle
      for (int c = 0; c < CLIENTS; c++) begin
        if (!(req_valid[c] && !req_ready[c])) begin
          if (send_queue[c].size() != 0 && int'($urandom_range(99)) >= gap_percent[c]) begin
            req_valid[c] <= 1'b1;
            req[c] <= send_queue[c][0];
          end else begin
            req_valid[c] <= 1'b0;
            req[c] <= hd_mem_req_t'({$urandom(), $urandom()});
          end
        end
        rsp_ready[c] <= int'($urandom_range(99)) < ready_percent[c];
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > longint'(watchdog_limit)) begin
      $display("RESULT: FAIL %s watchdog after %0d cycles", test_name(TEST), cycle);
      $finish;
    end
  end

  // Error pulses
  always @(posedge clk) begin
    if (rst_n && read_error) read_error_pulses++;
    if (rst_n && read_poisoned) read_poisoned_pulses++;
    if (rst_n && read_poisoned && !read_error) fail("poisoned read without a read error");
    if (rst_n && write_error) write_error_pulses++;
  end

  // A failed write whose entry takes a newer write in its response cycle is
  // rewritten, so it must be neither poisoned nor held
  int merged_failures;
  bit merged_failure_seen;
  int poisoned_before;

`ifndef HD_ROUTED_NETLIST
  always @(posedge clk) begin
    if (rst_n && merged_failure_seen && int'(poisoned_count) > poisoned_before) begin
      fail("failed write poisoned although a newer write merged in its response cycle");
    end
    merged_failure_seen = rst_n && u_dut.u_wq.b0_valid && u_dut.u_wq.b0_resp[1] &&
        (u_dut.u_wq.state[u_dut.u_wq.b0_entry] == hd_mem_pkg::ENTRY_FLIGHT) &&
        u_dut.u_wq.merge_now[u_dut.u_wq.b0_entry] && (u_dut.u_wq.held_count == '0);
    poisoned_before = int'(poisoned_count);
    if (merged_failure_seen) merged_failures++;
  end
`endif

  // ---------------------------------------------------------------------------
  // Helpers for the tests
  // ---------------------------------------------------------------------------

  function automatic line_t random_line();
    line_t value;
    for (int k = 0; k < LINE_W / 32; k++) begin
      value[32*k+:32] = $urandom();
    end
    return value;
  endfunction

  function automatic logic [LINE_BYTES-1:0] random_strobe();
    logic [LINE_BYTES-1:0] value;
    value = {$urandom(), $urandom()};
    return value;
  endfunction

  task automatic expect_value(input string what, input longint got, input longint expected);
    if (got != expected) begin
      fail($sformatf("%s is %0d, expected %0d", what, got, expected));
    end
  endtask

  task automatic check_final_memory();
    int lines;
    foreach (versions[line]) begin
      if (u_slave.peek(line) != latest(line)) begin
        fail($sformatf("HBM line %0h differs from the last accepted write", line));
      end
      lines++;
    end
    $display("final memory: %0d lines compared", lines);
  endtask

  task automatic finish();
    if (u_slave.protocol_errors != 0) begin
      fail($sformatf("%0d AXI protocol errors seen by the HBM model", u_slave.protocol_errors));
    end
    $display("reads checked %0d, writes checked %0d, HBM reads %0d, HBM writes %0d", read_checks,
             write_checks, hbm_reads, hbm_writes);
    $display("peak outstanding reads %0d (model %0d)", peak_reads_outstanding,
             u_slave.peak_outstanding_reads);
    if (errors == 0) begin
      $display("RESULT: PASS %s", test_name(TEST));
    end else begin
      $display("RESULT: FAIL %s %0d errors", test_name(TEST), errors);
    end
    $finish;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // -----------------------------------------------------------------------------
  // Small helpers
  // -----------------------------------------------------------------------------

  task automatic wait_write_accept(input int client, input int tag);
    while (writes[client][tag].accept_cycle == 0) begin
      @(posedge clk);
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic line_t apply_strobe(line_t old, line_t data, logic [LINE_BYTES-1:0] strobe);
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (strobe[b]) begin
        old[8*b+:8] = data[8*b+:8];
      end
    end
    return old;
  endfunction

  // -----------------------------------------------------------------------------
  // Forwarding of reads behind queued writes
  // -----------------------------------------------------------------------------

  task automatic test_forward();
    longint line;
    line_t  data;
    line_t  second;
    int     write_tag;
    int     read_tag;
    int     reads_before;

    // Writes complete only after the longest latency
    u_slave.min_latency = u_slave.max_latency;

    line = 64'h1000;
    data = random_line();
    send_write(CLIENT_WB, line, data, '1, 0, write_tag);
    wait_write_accept(CLIENT_WB, write_tag);
    reads_before = hbm_reads;
    send_read(CLIENT_CTX, line, 1, 0, read_tag);
    wait_read(CLIENT_CTX, read_tag);
    if (reads[CLIENT_CTX][read_tag].data[0] != data) fail("forwarded line differs from the write");
    if (writes[CLIENT_WB][write_tag].done) fail("write acknowledged before the forwarded read");
    if (u_slave.peek(line) == data) fail("HBM already held the line, forwarding untested");
    expect_value("HBM reads for a forwarded read", hbm_reads - reads_before, 0);

    // Two lines, one queued and one not: HBM is read and the queued line merged
    second = random_line();
    send_write(CLIENT_WB, line + 2, second, '1, 0, write_tag);
    wait_write_accept(CLIENT_WB, write_tag);
    reads_before = hbm_reads;
    send_read(CLIENT_CTX, line + 2, 2, 0, read_tag);
    wait_read(CLIENT_CTX, read_tag);
    if (reads[CLIENT_CTX][read_tag].data[0] != second) fail("queued line of a two-line read");
    if (reads[CLIENT_CTX][read_tag].data[1] != u_slave.initial_line(line + 3)) begin
      fail("HBM line of a two-line read");
    end
    expect_value("HBM reads for a half-queued read", hbm_reads - reads_before, 1);

    // Write and read accepted in one cycle: the read sees the write
    data = random_line();
    send_write(CLIENT_TABLE, line + 8, data, '1, 0, write_tag);
    send_read(CLIENT_SEG, line + 8, 1, 0, read_tag);
    wait_read(CLIENT_SEG, read_tag);
    expect_value("accept cycle of the read", reads[CLIENT_SEG][read_tag].accept_cycle,
                 writes[CLIENT_TABLE][write_tag].accept_cycle);
    if (reads[CLIENT_SEG][read_tag].data[0] != data) fail("read accepted with its write");

    // Read of a line whose write completed: no forwarding, HBM has it
    wait_idle();
    reads_before = hbm_reads;
    send_read(CLIENT_TIMER, line, 1, 0, read_tag);
    wait_read(CLIENT_TIMER, read_tag);
    expect_value("HBM reads after the write completed", hbm_reads - reads_before, 1);

    u_slave.min_latency = 64;
    wait_idle();
    check_final_memory();
  endtask

  // -----------------------------------------------------------------------------
  // Masked writes merged in order
  // -----------------------------------------------------------------------------

  task automatic test_merge();
    longint                  line;
    line_t                   first;
    line_t                   second;
    line_t                   expected;
    logic   [LINE_BYTES-1:0] first_strobe;
    logic   [LINE_BYTES-1:0] second_strobe;
    int                      tag;
    int                      read_tag;
    int                      writes_before;
    int                      reads_before;

    u_slave.min_latency = u_slave.max_latency;

    // Two overlapping masked writes, then a read
    line = 64'h2000;
    first = random_line();
    second = random_line();
    first_strobe = 64'h0000_0000_0000_FFFF;
    second_strobe = 64'h0000_0000_FFFF_FF00;
    expected = apply_strobe(apply_strobe(u_slave.initial_line(line), first, first_strobe), second,
                            second_strobe);
    reads_before = hbm_reads;
    send_write(CLIENT_TIMER, line, first, first_strobe, 0, tag);
    wait_write_accept(CLIENT_TIMER, tag);
    send_write(CLIENT_WB, line, second, second_strobe, 0, tag);
    wait_write_accept(CLIENT_WB, tag);
    send_read(CLIENT_CTX, line, 1, 0, read_tag);
    wait_read(CLIENT_CTX, read_tag);
    if (reads[CLIENT_CTX][read_tag].data[0] != expected) fail("merge of two masked writes");
    expect_value("HBM reads for a masked hit", hbm_reads - reads_before, 1);

    // A masked write while the previous one is in flight is written again
    line = 64'h2040;
    first = random_line();
    second = random_line();
    writes_before = hbm_writes;
    send_write(CLIENT_TIMER, line, first, 64'h0000_00FF_0000_0000, 0, tag);
    while (hbm_writes == writes_before) @(posedge clk);
    send_write(CLIENT_SEG, line, second, 64'hFF00_0000_0000_00F0, 0, tag);
    wait_write_accept(CLIENT_SEG, tag);
    send_read(CLIENT_CTX, line, 1, 0, read_tag);
    wait_read(CLIENT_CTX, read_tag);
    expected = apply_strobe(
        apply_strobe(
            u_slave.initial_line(line), first, 64'h0000_00FF_0000_0000
        ),
        second,
        64'hFF00_0000_0000_00F0
    );
    if (reads[CLIENT_CTX][read_tag].data[0] != expected) fail("merge with a write in flight");
    wait_idle();
    expect_value("AXI writes to a line rewritten after its response", u_slave.writes_to[line], 2);

    // Two halves make a whole line
    line   = 64'h2080;
    first  = random_line();
    second = random_line();
    send_write(CLIENT_WB, line, first, 64'h0000_0000_FFFF_FFFF, 0, tag);
    send_write(CLIENT_WB, line, second, 64'hFFFF_FFFF_0000_0000, 0, tag);
    wait_write_accept(CLIENT_WB, tag);
    send_read(CLIENT_TABLE, line, 1, 0, read_tag);
    wait_read(CLIENT_TABLE, read_tag);
    expected = {second[511:256], first[255:0]};
    if (reads[CLIENT_TABLE][read_tag].data[0] != expected) fail("two halves of a line");

    u_slave.min_latency = 64;
    wait_idle();
    if (u_slave.peek(line) != expected) fail("HBM line after two merged halves");
    check_final_memory();
  endtask

  // -----------------------------------------------------------------------------
  // Writes to one line back to back
  // -----------------------------------------------------------------------------

  task automatic test_same_line();
    longint line;
    int     tag;
    int     count;

    line  = 64'h3001;
    count = 0;
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 24; i++) begin
        int client;
        client = (i % 3 == 0) ? CLIENT_WB : ((i % 3 == 1) ? CLIENT_TIMER : CLIENT_TABLE);
        send_write(client, line, random_line(), (i % 4 == 0) ? '1 : random_strobe(), 0, tag);
        count++;
        if (i % 5 == 0) begin
          send_read(CLIENT_CTX, line, 1, 0, tag);
        end
        if (i % 7 == 0) begin
          send_read(CLIENT_SEG, line - 1, 3, 0, tag);
        end
        if (round % 2 == 1) begin
          wait_cycles(int'($urandom_range(0, 40)));
        end
      end
      wait_cycles(int'($urandom_range(0, 300)));
    end
    wait_idle();
    $display("same line: %0d writes accepted, %0d AXI writes", count, u_slave.writes_to[line]);
    if (u_slave.writes_to[line] > count || u_slave.writes_to[line] == 0) begin
      fail("AXI write count of the line out of range");
    end
    if (u_slave.peek(line) != latest(line)) fail("final line differs from the last write");
    check_final_memory();
  endtask

  // -----------------------------------------------------------------------------
  // Error responses and the poisoned table
  // -----------------------------------------------------------------------------

  task automatic test_error();
    localparam int MANY = 20;
    longint line;
    line_t  data;
    int     tag;
    int     tags [MANY];

    // Write error poisons the line, a read of it fails, a rewrite clears it
    line = 64'h4000;
    u_slave.fail_writes(line, 1);
    send_write(CLIENT_WB, line, random_line(), '1, 1, tag);
    wait_write(CLIENT_WB, tag);
    wait_cycles(4);
    expect_value("write error pulses", write_error_pulses, 1);
    expect_value("poisoned lines", poisoned_count, 1);
    send_read(CLIENT_CTX, line, 2, 1, tag);
    wait_read(CLIENT_CTX, tag);
    if (!reads[CLIENT_CTX][tag].error[0] || !reads[CLIENT_CTX][tag].error[1]) begin
      fail("poisoned read without error on every line");
    end
    expect_value("read error pulses", read_error_pulses, 1);
    expect_value("poisoned read pulses", read_poisoned_pulses, 1);
    data = random_line();
    send_write(CLIENT_WB, line, data, '1, 0, tag);
    wait_write(CLIENT_WB, tag);
    wait_cycles(4);
    expect_value("poisoned lines after the rewrite", poisoned_count, 0);
    send_read(CLIENT_CTX, line, 2, 0, tag);
    wait_read(CLIENT_CTX, tag);
    if (reads[CLIENT_CTX][tag].data[0] != data) fail("rewritten line");

    // A read that fails by itself
    line = 64'h5000;
    u_slave.fail_reads(line + 2, 1);
    send_read(CLIENT_SEG, line, 4, 1, tag);
    wait_read(CLIENT_SEG, tag);
    for (int k = 0; k < 4; k++) begin
      if (!reads[CLIENT_SEG][tag].error[k]) fail("failed read without error on every line");
    end
    expect_value("read error pulses", read_error_pulses, 2);
    expect_value("poisoned read pulses after an error response", read_poisoned_pulses, 1);
    send_read(CLIENT_SEG, line, 4, 0, tag);
    wait_read(CLIENT_SEG, tag);

    // More failed lines than the table holds: the rest stay in the queue
    for (int i = 0; i < MANY; i++) begin
      u_slave.fail_writes(64'h6000 + 4 * i, 1);
      send_write(CLIENT_TABLE, 64'h6000 + 4 * i, random_line(), '1, 1, tags[i]);
    end
    wait_idle();
    expect_value("poisoned lines with the table full", poisoned_count, MANY);
`ifndef HD_ROUTED_NETLIST
    expect_value("held entries", u_dut.u_wq.held_count, MANY - 16);
`endif
    for (int i = 0; i < MANY; i++) begin
      send_read(CLIENT_TIMER, 64'h6000 + 4 * i, 1, 1, tags[i]);
    end
    wait_idle();
    for (int i = 0; i < MANY; i++) begin
      send_write(CLIENT_TABLE, 64'h6000 + 4 * i, random_line(), '1, 0, tags[i]);
    end
    wait_idle();
    expect_value("poisoned lines after rewrites", poisoned_count, 0);
    for (int i = 0; i < MANY; i++) begin
      send_read(CLIENT_TIMER, 64'h6000 + 4 * i, 1, 0, tags[i]);
    end
    wait_idle();
    expect_value("write error pulses", write_error_pulses, MANY + 1);
    expect_value("read error pulses", read_error_pulses, MANY + 2);
    expect_value("poisoned read pulses", read_poisoned_pulses, MANY + 1);

    // Failed writes met by a rewrite near their response, one offset per line
    u_slave.min_latency   = 64;
    u_slave.max_latency   = 64;
    u_slave.ready_percent = 100;
    u_slave.valid_percent = 100;
    for (int offset = 0; offset < 40; offset++) begin
      int writes_before;
      line = 64'h7000 + 4 * offset;
      u_slave.fail_writes(line, 1);
      writes_before = hbm_writes;
      send_write(CLIENT_WB, line, random_line(), '1, -1, tag);
      while (hbm_writes == writes_before) @(posedge clk);
      wait_cycles(44 + offset);
      send_write(CLIENT_TABLE, line, random_line(), '1, -1, tag);
      wait_idle();
    end
`ifndef HD_ROUTED_NETLIST
    $display("failed writes merged in their response cycle: %0d", merged_failures);
    if (merged_failures == 0) fail("no failed write met a merge in its response cycle");
`endif
    expect_value("poisoned lines after the late rewrites", poisoned_count, 0);
    u_slave.min_latency   = 64;
    u_slave.max_latency   = 170;
    u_slave.ready_percent = 85;
    u_slave.valid_percent = 90;
    check_final_memory();
  endtask

  // -----------------------------------------------------------------------------
  // Poison kept for the lanes of failed writes
  // -----------------------------------------------------------------------------

  // Each step is a write that fails or succeeds under its strobes, then a
  // read that must fail while a lane of a failed write is not rewritten, and
  // must return the latest bytes once every such lane is
  task automatic poison_step(input longint line, input logic [LINE_BYTES-1:0] strobe,
                             input bit write_fails, input bit read_fails);
    int tag;
    if (write_fails) begin
      u_slave.fail_writes(line, 1);
    end
    send_write(CLIENT_TIMER, line, random_line(), strobe, int'(write_fails), tag);
    wait_write(CLIENT_TIMER, tag);
    wait_idle();
    send_read(CLIENT_TIMER, line, 1, int'(read_fails), tag);
    wait_read(CLIENT_TIMER, tag);
    wait_idle();
  endtask

  task automatic test_poison_lanes();
    localparam logic [LINE_BYTES-1:0] LOW = 64'h0000_0000_FFFF_FFFF;
    localparam logic [LINE_BYTES-1:0] HIGH = ~LOW;
    localparam logic [LINE_BYTES-1:0] FIRST = 64'h0000_0000_0000_00FF;
    localparam logic [LINE_BYTES-1:0] SECOND = 64'h0000_0000_0000_FF00;
    longint line;

    // A rewrite of other lanes, then of part of the failed ones, leaves the
    // line poisoned; the rest of the failed lanes clear it
    line = 64'h8000;
    poison_step(line, '1, 1'b0, 1'b0);
    poison_step(line, LOW, 1'b1, 1'b1);
    expect_value("poisoned lines after a failed masked write", poisoned_count, 1);
    poison_step(line, HIGH, 1'b0, 1'b1);
    poison_step(line, FIRST, 1'b0, 1'b1);
    expect_value("poisoned lines with failed lanes left", poisoned_count, 1);
    poison_step(line, LOW & ~FIRST, 1'b0, 1'b0);
    expect_value("poisoned lines once every failed lane is rewritten", poisoned_count, 0);

    // A second failure on a poisoned line adds its lanes
    line = 64'h8100;
    poison_step(line, FIRST, 1'b1, 1'b1);
    poison_step(line, SECOND, 1'b1, 1'b1);
    poison_step(line, FIRST, 1'b0, 1'b1);
    expect_value("poisoned lines after a second failure", poisoned_count, 1);
    poison_step(line, SECOND, 1'b0, 1'b0);
    expect_value("poisoned lines after both rewrites", poisoned_count, 0);

    // A full rewrite clears a masked failure at once
    line = 64'h8200;
    poison_step(line, SECOND, 1'b1, 1'b1);
    poison_step(line, '1, 1'b0, 1'b0);
    expect_value("poisoned lines after a full rewrite", poisoned_count, 0);

    expect_value("write error pulses", write_error_pulses, 4);
    check_final_memory();
  endtask

  // -----------------------------------------------------------------------------
  // Priority and guaranteed share
  // -----------------------------------------------------------------------------

  task automatic test_share();
    localparam int PER_CLIENT = 600;
    int tag;
    int urgent_total;
    int low_at_urgent_end;
    bit sampled;

    for (int c = 0; c < CLIENTS; c++) begin
      fork
        automatic int client = c;
        begin
          for (int i = 0; i < PER_CLIENT; i++) begin
            int write_tag;
            send_write(client, 64'h1_0000 * (client + 1) + i, random_line(), '1, 0, write_tag);
          end
        end
      join_none
    end
    sampled = 1'b0;
    while (!sampled) begin
      @(posedge clk);
      urgent_total = write_grants[0] + write_grants[1] + write_grants[2];
      if (urgent_total == 3 * PER_CLIENT) begin
        low_at_urgent_end = write_grants[3] + write_grants[4];
        sampled = 1'b1;
      end
    end
    wait fork;
    wait_idle();
    $display("writes: longest context run while others waited %0d, others had %0d of %0d grants",
             max_write_streak, low_at_urgent_end, urgent_total + low_at_urgent_end);
    if (max_write_streak > 7) fail("segment and timer writes starved past one grant in 8");
    if (low_at_urgent_end * 9 < urgent_total) fail("segment and timer writes below one in 9");
    if (low_at_urgent_end * 3 > urgent_total) fail("context writes not ahead of the others");

    for (int c = 0; c < CLIENTS; c++) begin
      fork
        automatic int client = c;
        begin
          for (int i = 0; i < PER_CLIENT; i++) begin
            int read_tag;
            send_read(client, 64'h1_0000 * (client + 1) + 2 * (i % 32), 2, 0, read_tag);
          end
        end
      join_none
    end
    wait fork;
    wait_idle();
    $display("reads: longest context run while others waited %0d, grants %0d %0d %0d %0d %0d",
             max_read_streak, read_grants[0], read_grants[1], read_grants[2], read_grants[3],
             read_grants[4]);
`ifndef HD_ROUTED_NETLIST
    if (max_read_streak > 7) fail("segment and timer reads starved past one grant in 8");
`endif
    check_final_memory();
  endtask

  // -----------------------------------------------------------------------------
  // Response backpressure
  // -----------------------------------------------------------------------------

  task automatic test_backpressure();
    int tag;
    int ctx_tags[32];
    int reads_before;
    bit others_done;
    longint start;

    ready_percent[CLIENT_CTX] = 0;
    for (int i = 0; i < 32; i++) begin
      send_read(CLIENT_CTX, 64'h7000 + 2 * i, 2, 0, ctx_tags[i]);
    end
    for (int i = 0; i < 8; i++) begin
      send_write(CLIENT_CTX, 64'h7100 + i, random_line(), '1, 0, tag);
    end
    for (int c = 1; c < CLIENTS; c++) begin
      ready_percent[c] = 50;
    end
    reads_before = hbm_reads;
    for (int c = 1; c < CLIENTS; c++) begin
      fork
        automatic int client = c;
        begin
          for (int i = 0; i < 150; i++) begin
            int op_tag;
            if (i % 2 == 0) begin
              send_read(client, 64'h7200 + 64 * client + (i % 60), 1 + (i % 4), 0, op_tag);
            end else begin
              send_write(client, 64'h7200 + 64 * client + (i % 60), random_line(), random_strobe(),
                         0, op_tag);
            end
          end
        end
      join_none
    end
    wait fork;

    // The other clients finish while the context client takes nothing
    start = cycle;
    others_done = 1'b0;
    while (!others_done && cycle - start < 100000) begin
      @(posedge clk);
      others_done = 1'b1;
      for (int c = 1; c < CLIENTS; c++) begin
        if (send_queue[c].size() != 0) others_done = 1'b0;
        for (int t = 0; t < TAGS; t++) begin
          if (reads[c][t].busy || writes[c][t].busy) others_done = 1'b0;
        end
      end
    end
    if (!others_done) fail("other clients stalled behind a stalled context client");
    for (int i = 0; i < 32; i++) begin
      if (reads[CLIENT_CTX][ctx_tags[i]].received != 0)
        fail("context line delivered without ready");
    end
    if (hbm_reads - reads_before < 32 + 300) fail("HBM reads stalled behind the stalled client");

    // Release it
    ready_percent[CLIENT_CTX] = 100;
    wait_idle();

    // Everyone throttled
    for (int c = 0; c < CLIENTS; c++) begin
      ready_percent[c] = 15;
      fork
        automatic int client = c;
        begin
          for (int i = 0; i < 120; i++) begin
            int op_tag;
            if (i % 3 != 0) begin
              send_read(client, 64'h7800 + (i % 48), 1 + (i % 4), 0, op_tag);
            end else begin
              send_write(client, 64'h7800 + (i % 48), random_line(), random_strobe(), 0, op_tag);
            end
          end
        end
      join_none
    end
    wait fork;
    wait_idle();
    check_final_memory();
  endtask

  // -----------------------------------------------------------------------------
  // Random traffic from every client
  // -----------------------------------------------------------------------------

  // With errors, writes are whole lines, so a successful rewrite restores a
  // line, and each outcome is left open: a line that fails must read as an
  // error, never as stale data.
  task automatic test_random(input bit with_errors);
    localparam int OPERATIONS = 1500;
    localparam int REGION_LINES = 48;
    int expect_error;

    expect_error = with_errors ? -1 : 0;
    for (int c = 0; c < CLIENTS; c++) begin
      gap_percent[c]   = int'($urandom_range(0, 50));
      ready_percent[c] = int'($urandom_range(50, 100));
    end
    for (int c = 0; c < CLIENTS; c++) begin
      fork
        automatic int client = c;
        begin
          for (int i = 0; i < OPERATIONS; i++) begin
            int                      op_tag;
            longint                  region;
            longint                  offset;
            int                      lines;
            logic   [LINE_BYTES-1:0] strobe;
            region = 64'h8000 + 64'h40 * longint'($urandom_range(0, 2));
            offset = longint'($urandom_range(0, REGION_LINES - 1));
            if ($urandom_range(99) < 45) begin
              strobe = (with_errors || $urandom_range(1) == 0) ? '1 : random_strobe();
              if (with_errors && $urandom_range(99) < 4) begin
                u_slave.fail_writes(region + offset, 1);
              end
              send_write(client, region + offset, random_line(), strobe, expect_error, op_tag);
            end else begin
              lines = int'($urandom_range(1, 4));
              if (with_errors && $urandom_range(99) < 2) begin
                u_slave.fail_reads(region + offset, 1);
              end
              send_read(client, region + offset, lines, expect_error, op_tag);
            end
            if ($urandom_range(99) < 10) begin
              wait_cycles(int'($urandom_range(0, 60)));
            end
          end
        end
      join_none
    end
    wait fork;
    wait_idle();
    if (!with_errors) begin
      check_final_memory();
    end else begin
      int failed_lines;
      u_slave.read_fail.delete();
      foreach (versions[line]) begin
        if (u_slave.peek(line) != latest(line)) begin
          int tag;
          send_read(CLIENT_CTX, line, 1, 1, tag);
          failed_lines++;
        end
      end
      wait_idle();
      $display("random with errors: %0d write errors, %0d read errors, %0d lines left poisoned",
               write_errors_seen, read_errors_seen, failed_lines);
      if (write_errors_seen == 0 || read_errors_seen == 0) fail("no errors were injected");
    end
  endtask


  // Context reads are delivered as they complete: a read never waits for one
  // accepted before it, so each tag is held for about its own latency
  task automatic test_ctx_order();
    int     count = 2000;
    int     tag;
    int     inversions = 0;
    real    hold = 0.0;
    longint first_accept;
    longint last_done;
    for (int index = 0; index < count; index++) begin
      send_read(CLIENT_CTX, 4 * longint'(index), 2, 0, tag);
    end
    wait_idle();
    first_accept = ctx_accept_cycle[0];
    last_done = 0;
    for (int index = 0; index < count; index++) begin
      longint line = 4 * longint'(index);
      if (!ctx_done_cycle.exists(line)) begin
        fail($sformatf("context read %0d not delivered", index));
        continue;
      end
      hold += real'(ctx_done_cycle[line] - ctx_accept_cycle[line]);
      if (ctx_done_cycle[line] > last_done) last_done = ctx_done_cycle[line];
      if ((index > 0) && (ctx_done_cycle[line] < ctx_done_cycle[line-4])) inversions++;
    end
    hold = hold / real'(count);
    $display("ctx order: %0d reads, %0d delivered before the read accepted ahead of them", count,
             inversions);
    $display("ctx order: mean hold %0.1f cycles for %0d to %0d of latency, %0.3f reads per cycle",
             hold, u_slave.min_latency, u_slave.max_latency,
             real'(count) / real'(last_done - first_accept));
    if (inversions < count / 10) fail("context reads delivered in acceptance order");
    if (hold > real'(u_slave.min_latency + u_slave.max_latency) / 2.0 + 40.0) begin
      fail($sformatf("mean hold of %0.1f cycles is above the mean latency", hold));
    end
  endtask

  // ---------------------------------------------------------------------------
  // mem_reset: a reset leaves no read slot waiting for HBM
  // ---------------------------------------------------------------------------

  // The read path keeps the address of its last accepted read through a
  // reset, so a write to that line right after the reset must not wait for
  // a read that no longer exists
  task automatic test_reset();
    longint line;
    line_t  data;
    int     read_tag;
    int     write_tag;
    longint start;
    int     bound;

    line = 64'h2400;
    send_read(CLIENT_CTX, line, 1, 0, read_tag);
    wait_read(CLIENT_CTX, read_tag);
    wait_idle();

    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    bound = 2 * u_slave.max_latency + 200;
    data  = random_line();
    send_write(CLIENT_WB, line, data, '1, 0, write_tag);
    start = cycle;
    while (!writes[CLIENT_WB][write_tag].done && cycle - start < longint'(bound)) begin
      @(posedge clk);
    end
    if (!writes[CLIENT_WB][write_tag].done) begin
      fail($sformatf("write to line %0h not done %0d cycles after the reset", line, bound));
      finish();
    end

    wait_idle();
    check_final_memory();
  endtask

  // -----------------------------------------------------------------------------
  // Line order across the client slices
  // -----------------------------------------------------------------------------

  // Context and table writes to other lines keep the write arbiter busy, so a
  // request to a line often waits in its slice while a later one to the same
  // line arrives at another client. Each round has one of four cases: a read
  // one cycle behind a context write, an urgent write one cycle behind a
  // timer write, a read taken with a write, and two low-priority writes taken
  // in one cycle. Without the order across the slices the read overtakes the
  // write or the later write lands first, and the scoreboard and the final
  // memory see it.
  int order_wait_cycles;

`ifndef HD_ROUTED_NETLIST
  logic [CLIENTS-1:0] order_wait;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_order_wait
    assign order_wait[c] = (u_dut.u_order.g_client[c].u_slice.count != '0) && !u_dut.req_valid[c];
  end

  always @(posedge clk) begin
    if (rst_n) order_wait_cycles += $countones(order_wait);
  end
`endif

  int order_rounds;

  // A round's requests are checked in the order in which the slices took
  // them: the first write (if any) no later than the last, the read after the
  // last write or in its cycle. A round taken in another order is left to the
  // scoreboard, which checks every read against the accept order. The write
  // tags are read at their accept, long before their response frees them.
  task automatic check_line_order(input int round, input int first_client, input int first_tag,
                                  input int last_client, input int last_tag, input int read_client,
                                  input int read_tag, input int index, input line_t expected);
    longint serial;
    serial = reads[read_client][read_tag].serial;
    fork
      begin
        longint first_accept;
        longint last_accept;
        bit     in_order;
        if (first_client >= 0) begin
          wait_write_accept(first_client, first_tag);
          first_accept = writes[first_client][first_tag].accept_cycle;
        end
        wait_write_accept(last_client, last_tag);
        last_accept = writes[last_client][last_tag].accept_cycle;
        while (!finished_data.exists(serial)) @(posedge clk);
        in_order = finished_accept[serial] >= last_accept;
        if (first_client >= 0) begin
          in_order = in_order && (first_accept < last_accept ||
                                  (first_accept == last_accept && first_client < last_client));
        end
        if (in_order) begin
          order_rounds++;
          if (finished_data[serial][index] != expected) begin
            fail($sformatf("round %0d: the read did not return the last write of its line", round));
          end
        end
      end
    join_none
  endtask

  task automatic test_line_order();
    localparam int ROUNDS = 240;
    localparam int STREAM = 1600;
    longint line;
    line_t  data [ROUNDS];
    int     first_tag;
    int     last_tag;
    int     read_tag;

    u_slave.min_latency = 12;
    u_slave.max_latency = 20;
    for (int c = 0; c < 2; c++) begin
      fork
        automatic int client = c;
        begin
          for (int i = 0; i < STREAM; i++) begin
            int stream_tag;
            send_write(client, 64'h7_0000 * (client + 1) + i, random_line(), '1, 0, stream_tag);
          end
        end
      join_none
    end
    wait_cycles(30);

    for (int round = 0; round < ROUNDS; round++) begin
      line = 64'h9002 + 64'(8 * round);
      data[round] = random_line();
      case (round % 4)
        0: begin
          send_write(CLIENT_WB, line, data[round], '1, 0, last_tag);
          @(posedge clk);
          send_read(CLIENT_SEG, line - 1, 3, 0, read_tag);
          check_line_order(round, -1, 0, CLIENT_WB, last_tag, CLIENT_SEG, read_tag, 1, data[round]);
        end
        1: begin
          send_write(CLIENT_TIMER, line, random_line(), '1, 0, first_tag);
          @(posedge clk);
          send_write(CLIENT_WB, line, data[round], '1, 0, last_tag);
          @(posedge clk);
          send_read(CLIENT_SEG, line, 1, 0, read_tag);
          check_line_order(round, CLIENT_TIMER, first_tag, CLIENT_WB, last_tag, CLIENT_SEG, read_tag,
                           0, data[round]);
        end
        2: begin
          while (send_queue[CLIENT_WB].size() != 0 || send_queue[CLIENT_TIMER].size() != 0 ||
                 !req_ready[CLIENT_WB] || !req_ready[CLIENT_TIMER]) begin
            @(posedge clk);
          end
          send_write(CLIENT_WB, line, data[round], '1, 0, last_tag);
          send_read(CLIENT_TIMER, line, 2, 0, read_tag);
          check_line_order(round, -1, 0, CLIENT_WB, last_tag, CLIENT_TIMER, read_tag, 0,
                           data[round]);
        end
        default: begin
          while (send_queue[CLIENT_SEG].size() != 0 || send_queue[CLIENT_TIMER].size() != 0 ||
                 !req_ready[CLIENT_SEG] || !req_ready[CLIENT_TIMER]) begin
            @(posedge clk);
          end
          send_write(CLIENT_SEG, line, random_line(), '1, 0, first_tag);
          send_write(CLIENT_TIMER, line, data[round], '1, 0, last_tag);
          wait_write_accept(CLIENT_TIMER, last_tag);
          send_read(CLIENT_WB, line, 1, 0, read_tag);
          check_line_order(round, CLIENT_SEG, first_tag, CLIENT_TIMER, last_tag, CLIENT_WB, read_tag,
                           0, data[round]);
        end
      endcase
      wait_cycles(int'($urandom_range(2, 6)));
    end

    wait fork;
    wait_idle();
    $display("line order: %0d rounds, %0d in the intended accept order, %0d slice cycles held back",
             ROUNDS, order_rounds, order_wait_cycles);
    if (order_rounds < ROUNDS / 2) fail("too few rounds took their requests in the intended order");
`ifndef HD_ROUTED_NETLIST
    if (order_wait_cycles < ROUNDS / 4) begin
      fail("the order across the slices held back too few requests to test it");
    end
`endif
    u_slave.min_latency = 64;
    u_slave.max_latency = 170;
    check_final_memory();
  endtask

  task automatic run_test();
    case (TEST)
      TEST_FORWARD:      test_forward();
      TEST_MERGE:        test_merge();
      TEST_SAME_LINE:    test_same_line();
      TEST_ERROR:        test_error();
      TEST_SHARE:        test_share();
      TEST_BACKPRESSURE: test_backpressure();
      TEST_RANDOM_ERROR: test_random(1'b1);
      TEST_CTX_ORDER:    test_ctx_order();
      TEST_RESET:        test_reset();
      TEST_POISON_LANES: test_poison_lanes();
      TEST_LINE_ORDER:   test_line_order();
      default:           test_random(1'b0);
    endcase
  endtask

  initial begin
    void'($urandom(SEED));
    for (int c = 0; c < CLIENTS; c++) begin
      gap_percent[c]   = 0;
      ready_percent[c] = 100;
    end
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    run_test();
    finish();
  end

endmodule
