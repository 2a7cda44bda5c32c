// =============================================================================
// hd_order_slice_test.sv: three ordered slices against a queue model
// =============================================================================

// Each slice carries a kind bit (write), an address and a serial number. A
// request follows every older write to its address in another slice, and a
// write taken in the same cycle by another slice when the request is a read
// or the other slice has the lower index. The model keeps every slice as a
// queue with the cycle of each take, and a head must be offered exactly when
// no request that it follows is still held.
module hd_order_slice_test;

  localparam int SLICES = 3;
  localparam int PEERS = SLICES - 1;
  localparam int DEPTH = 2;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int ADDRESS_W = 2;
  localparam int SERIAL_W = 8;
  localparam int WIDTH = 1 + ADDRESS_W + SERIAL_W;
  localparam int RANDOM_CYCLES = 20000;
  localparam int FULL_RATE_CYCLES = 400;
  localparam int FULL_RATE_WARMUP = 8;
  localparam int WATCHDOG_CYCLES = 30000;

  typedef struct packed {
    logic                 write;
    logic [ADDRESS_W-1:0] address;
    logic [SERIAL_W-1:0]  serial;
  } request_t;

  typedef struct {
    request_t request;
    int       stamp;
  } entry_t;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;
  int   transfers;
  int   held_back;
  int   full_rate_cycles;
  bit   full_rate;

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Slices
  // ---------------------------------------------------------------------------

  logic     [SLICES-1:0]                   in_valid;
  logic     [SLICES-1:0]                   in_ready;
  request_t [SLICES-1:0]                   in_data;
  logic     [SLICES-1:0]                   out_valid;
  logic     [SLICES-1:0]                   out_ready;
  request_t [SLICES-1:0]                   out_data;
  logic     [SLICES-1:0][  DEPTH-1:0]      held_valid;
  request_t [SLICES-1:0][  DEPTH-1:0]      held_data;
  logic     [SLICES-1:0][COUNT_W-1:0]      count;
  logic     [SLICES-1:0]                   push;
  logic     [SLICES-1:0]                   pop;

  assign push = in_valid & in_ready;
  assign pop  = out_valid & out_ready;

  function automatic logic follows(request_t request, request_t older);
    return older.write && (older.address == request.address);
  endfunction

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    logic [PEERS-1:0][  DEPTH-1:0] after_held;
    logic [PEERS-1:0]              after_new;
    logic [PEERS-1:0][COUNT_W-1:0] peer_count;
    logic [PEERS-1:0]              peer_pop;

    for (genvar q = 0; q < PEERS; q++) begin : g_peer
      localparam int P = (q < s) ? q : q + 1;
      for (genvar k = 0; k < DEPTH; k++) begin : g_held
        assign after_held[q][k] = held_valid[P][k] && follows(in_data[s], held_data[P][k]);
      end
      assign after_new[q] = push[P] && follows(in_data[s], in_data[P]) &&
          (!in_data[s].write || (P < s));
      assign peer_count[q] = count[P];
      assign peer_pop[q] = pop[P];
    end

    hd_order_slice #(
        .WIDTH(WIDTH),
        .PEERS(PEERS)
    ) u_dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_valid     (in_valid[s]),
        .in_ready     (in_ready[s]),
        .in_data      (in_data[s]),
        .in_after_held(after_held),
        .in_after_new (after_new),
        .peer_count   (peer_count),
        .peer_pop     (peer_pop),
        .out_valid    (out_valid[s]),
        .out_ready    (out_ready[s]),
        .out_data     (out_data[s]),
        .held_valid   (held_valid[s]),
        .held_data    (held_data[s]),
        .count        (count[s])
    );
  end

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------

  entry_t model[SLICES][$];

  function automatic bit blocked(int slice);
    entry_t head;
    head = model[slice][0];
    for (int other = 0; other < SLICES; other++) begin
      if (other == slice) continue;
      for (int k = 0; k < model[other].size(); k++) begin
        if (follows(head.request, model[other][k].request) &&
            (model[other][k].stamp < head.stamp ||
             (model[other][k].stamp == head.stamp && (!head.request.write || other < slice)))) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // ---------------------------------------------------------------------------
  // Checks and stimulus
  // ---------------------------------------------------------------------------

  logic [SLICES-1:0][SERIAL_W-1:0] serial;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid  <= '0;
      out_ready <= '0;
      serial    <= '0;
      for (int s = 0; s < SLICES; s++) model[s].delete();
    end else begin
      cycle++;
      for (int s = 0; s < SLICES; s++) begin
        bit expect_offer;
        if ($isunknown({in_ready[s], out_valid[s], count[s]})) fail("unknown flags");
        // in_ready is a register and rises one cycle after the reset
        if (cycle > 1 && in_ready[s] !== (model[s].size() < DEPTH)) begin
          fail($sformatf("slice %0d: in_ready %b with %0d entries", s, in_ready[s], model[s].size()));
        end
        if (count[s] !== COUNT_W'(model[s].size())) begin
          fail($sformatf("slice %0d: count %0d, model %0d", s, count[s], model[s].size()));
        end
        expect_offer = model[s].size() != 0 && !blocked(s);
        if (out_valid[s] !== expect_offer) begin
          fail($sformatf("slice %0d: out_valid %b, model %b", s, out_valid[s], expect_offer));
        end
        if (model[s].size() != 0 && !expect_offer) held_back++;
        if (out_valid[s] && out_data[s] !== model[s][0].request) begin
          fail($sformatf("slice %0d: out_data %h, expected %h", s, out_data[s], model[s][0].request));
        end
        if (full_rate && full_rate_cycles >= FULL_RATE_WARMUP && !(push[s] && pop[s])) begin
          fail($sformatf("slice %0d: bubble at full rate", s));
        end
      end

      // Pops, then pushes stamped with this cycle
      for (int s = 0; s < SLICES; s++) begin
        if (pop[s] && model[s].size() != 0) begin
          void'(model[s].pop_front());
          transfers++;
        end
      end
      for (int s = 0; s < SLICES; s++) begin
        if (push[s]) begin
          model[s].push_back('{request: in_data[s], stamp: cycle});
        end
      end

      // Random traffic on few addresses; at full rate each slice keeps to
      // its own address, so nothing waits
      full_rate <= cycle >= RANDOM_CYCLES && cycle < RANDOM_CYCLES + FULL_RATE_CYCLES;
      full_rate_cycles <= full_rate ? full_rate_cycles + 1 : 0;
      for (int s = 0; s < SLICES; s++) begin
        if (!(in_valid[s] && !in_ready[s])) begin
          if (full_rate || cycle >= RANDOM_CYCLES + FULL_RATE_CYCLES) begin
            in_valid[s] <= cycle < RANDOM_CYCLES + FULL_RATE_CYCLES;
            in_data[s]  <= '{write: 1'b1, address: ADDRESS_W'(s), serial: serial[s]};
          end else begin
            in_valid[s] <= int'($urandom_range(99)) < 60;
            in_data[s] <= '{
                write: 1'($urandom_range(1)),
                address: ADDRESS_W'($urandom_range(SLICES - 1)),
                serial: serial[s]
            };
          end
          serial[s] <= serial[s] + 1'b1;
        end
        out_ready[s] <= full_rate || cycle >= RANDOM_CYCLES + FULL_RATE_CYCLES ||
            int'($urandom_range(99)) < 55;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reset, watchdog and result
  // ---------------------------------------------------------------------------

  initial begin
    void'($urandom(31));
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
  end

  always @(negedge clk) begin
    bit empty;
    empty = 1'b1;
    for (int s = 0; s < SLICES; s++) if (model[s].size() != 0) empty = 1'b0;
    if (rst_n && ((cycle > RANDOM_CYCLES + FULL_RATE_CYCLES + 20 && empty) ||
                  cycle > WATCHDOG_CYCLES)) begin
      $display("hd_order_slice: %0d transfers, %0d slice cycles held back by the order, %0d errors",
               transfers, held_back, errors);
      if (cycle > WATCHDOG_CYCLES) begin
        $display("RESULT: FAIL hd_order_slice_test watchdog after %0d cycles", cycle);
      end else if (held_back < 1000) begin
        $display("RESULT: FAIL hd_order_slice_test only %0d cycles held back by the order",
                 held_back);
      end else if (errors != 0) begin
        $display("RESULT: FAIL hd_order_slice_test %0d errors", errors);
      end else begin
        $display("RESULT: PASS hd_order_slice_test");
      end
      $finish;
    end
  end

endmodule
