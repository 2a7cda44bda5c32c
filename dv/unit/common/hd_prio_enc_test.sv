// =============================================================================
// hd_prio_enc_test.sv: priority encoder, exhaustive for small sizes
// =============================================================================

// Every request pattern is applied for N up to 10, and random sparse and
// dense patterns for the larger sizes.
module hd_prio_enc_test;

  localparam int CONFIGS = 14;
  localparam int SIZES[CONFIGS] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 13, 64, 100, 320};
  localparam int EXHAUSTIVE_MAX = 10;
  localparam int RANDOM_PATTERNS = 20000;
  localparam int WATCHDOG_NS = 10000000;

  int errors[CONFIGS];
  int patterns[CONFIGS];
  logic [CONFIGS-1:0] done;

  for (genvar config_index = 0; config_index < CONFIGS; config_index++) begin : g_config
    localparam int N = SIZES[config_index];
    localparam int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1;

    logic [          N-1:0] request;
    logic [INDEX_WIDTH-1:0] index;
    logic                   found;

    hd_prio_enc #(
        .N(N)
    ) u_dut (
        .request(request),
        .index  (index),
        .found  (found)
    );

    function automatic logic [N-1:0] random_pattern();
      logic [N-1:0] pattern;
      int density;
      density = $urandom_range(3);
      for (int position = 0; position < N; position++) begin
        pattern[position] = (density == 0) ?
            ($urandom_range(N - 1) == 0) : ($urandom_range(99) < 25 * density);
      end
      return pattern;
    endfunction

    task automatic check();
      int lowest;
      lowest = -1;
      for (int position = N - 1; position >= 0; position--) begin
        if (request[position]) begin
          lowest = position;
        end
      end
      patterns[config_index]++;
      if (found !== (lowest >= 0) || (lowest >= 0 && int'(index) != lowest)) begin
        errors[config_index]++;
        if (errors[config_index] <= 10) begin
          $display("ERROR N=%0d: request %b gave found %b index %0d, expected %0d", N, request,
                   found, index, lowest);
        end
      end
    endtask

    initial begin
      done[config_index] = 1'b0;
      errors[config_index] = 0;
      patterns[config_index] = 0;
      if (N <= EXHAUSTIVE_MAX) begin
        for (int pattern = 0; pattern < (1 << N); pattern++) begin
          request = N'(pattern);
          #1 check();
        end
      end else begin
        for (int count = 0; count < RANDOM_PATTERNS; count++) begin
          request = random_pattern();
          #1 check();
        end
        for (int position = 0; position < N; position++) begin
          request = N'(1) << position;
          #1 check();
        end
        request = '0;
        #1 check();
      end
      done[config_index] = 1'b1;
    end
  end

  initial begin
    int total_errors;
    fork
      wait (&done);
      #(WATCHDOG_NS);
    join_any
    total_errors = 0;
    for (int index = 0; index < CONFIGS; index++) begin
      total_errors += errors[index];
      $display("N=%0d: %0d patterns, %0d errors", SIZES[index], patterns[index], errors[index]);
    end
    if (!(&done)) begin
      $display("RESULT: FAIL hd_prio_enc_test watchdog");
    end else if (total_errors != 0) begin
      $display("RESULT: FAIL hd_prio_enc_test %0d errors", total_errors);
    end else begin
      $display("RESULT: PASS hd_prio_enc_test");
    end
    $finish;
  end

endmodule
