// =============================================================================
// hd_arb_rr_tester.sv: round-robin arbiter against a pointer model
// =============================================================================

// Requesters either hold their request until granted or drop it at random.
// The model predicts every grant from the last grant taken, and a held
// request must be taken within N grants.
module hd_arb_rr_tester #(
    parameter  int    N           = 4,
    parameter  int    CYCLES      = 20000,
    parameter  string NAME        = "arbiter",
    localparam int    INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors,
    output int   grants
);

  logic [          N-1:0] request;
  logic                   advance;
  logic [          N-1:0] grant;
  logic [INDEX_WIDTH-1:0] grant_index;
  logic                   grant_valid;

  int                     last_taken;
  int                     waited      [N];
  int                     cycle;
  logic [          N-1:0] sticky;

  hd_arb_rr #(
      .N(N)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  task automatic fail(string what);
    errors++;
    if (errors <= 10) begin
      $display("ERROR %s cycle %0d: %s", NAME, cycle, what);
    end
  endtask

  // First requester after the last one taken, in cyclic order
  function automatic int predicted(logic [N-1:0] requests, int last);
    for (int step = 1; step <= N; step++) begin
      if (requests[(last+step)%N]) begin
        return (last + step) % N;
      end
    end
    return -1;
  endfunction

  always @(negedge clk) begin
    if (rst_n && !done) begin
      int expected_index;
      expected_index = predicted(request, last_taken);
      if (grant_valid !== (expected_index >= 0)) begin
        fail($sformatf("grant_valid %b for requests %b", grant_valid, request));
      end else if (grant_valid && (int'(grant_index) != expected_index ||
                                   grant !== N'(1) << expected_index)) begin
        fail($sformatf(
             "grant %b index %0d, expected index %0d (requests %b, last %0d)",
             grant,
             grant_index,
             expected_index,
             request,
             last_taken
             ));
      end else if (!grant_valid && grant !== '0) begin
        fail($sformatf("grant %b without grant_valid", grant));
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      request <= '0;
      advance <= 1'b0;
      sticky  <= '0;
      last_taken = N - 1;
      done  <= 1'b0;
      cycle <= 0;
      errors = 0;
      grants = 0;
      for (int requester = 0; requester < N; requester++) begin
        waited[requester] = 0;
      end
    end else begin
      logic [N-1:0] next_request;

      // Grants passed over a held request
      if (advance && grant_valid) begin
        grants++;
        last_taken = int'(grant_index);
        for (int requester = 0; requester < N; requester++) begin
          if (grant[requester] || !request[requester]) begin
            waited[requester] = 0;
          end else begin
            waited[requester]++;
            if (waited[requester] >= N) begin
              fail($sformatf("requester %0d passed over %0d times", requester, waited[requester]));
            end
          end
        end
      end

      // Sticky requesters keep asking until taken; the others change at random
      for (int requester = 0; requester < N; requester++) begin
        if (sticky[requester] && request[requester] && !(advance && grant[requester])) begin
          next_request[requester] = 1'b1;
        end else begin
          next_request[requester] = $urandom_range(99) < ((cycle % 2000 < 1000) ? 70 : 20);
        end
      end
      request <= next_request;
      sticky  <= N'({$urandom(), $urandom()});
      cycle   <= cycle + 1;
      done    <= cycle >= CYCLES;
    end
  end

  // Advance only with a grant, most of the time
  always @(negedge clk) begin
    advance <= rst_n && grant_valid && ($urandom_range(99) < 75);
  end

endmodule
