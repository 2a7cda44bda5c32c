// =============================================================================
// tb_mem_pick_tester.sv: data-carrying arbiter against hd_arb_rr
// =============================================================================

// Both arbiters see the same requests and advances. Their grants must agree
// in every cycle, and the granted data must be that of the granted requester.
module tb_mem_pick_tester #(
    parameter  int    N           = 4,
    parameter  int    WIDTH       = 1,
    parameter  int    CYCLES      = 20000,
    parameter  string NAME        = "pick",
    localparam int    INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors,
    output int   grants
);

  logic [          N-1:0]            request;
  logic [          N-1:0][WIDTH-1:0] request_data;
  logic                              advance;
  logic                              advance_draw;
  logic [          N-1:0]            grant;
  logic [INDEX_WIDTH-1:0]            grant_index;
  logic                              grant_valid;
  logic [      WIDTH-1:0]            grant_data;
  logic [          N-1:0]            reference_grant;
  logic [INDEX_WIDTH-1:0]            reference_index;
  logic                              reference_valid;
  logic [          N-1:0]            sticky;
  int                                cycle;
  int                                density;

  hd_mem_pick #(
      .N    (N),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (request),
      .request_data(request_data),
      .advance     (advance),
      .grant       (grant),
      .grant_index (grant_index),
      .grant_valid (grant_valid),
      .grant_data  (grant_data)
  );

  hd_arb_rr #(
      .N(N)
  ) u_reference (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (advance),
      .grant      (reference_grant),
      .grant_index(reference_index),
      .grant_valid(reference_valid)
  );

  assign advance = advance_draw && reference_valid;

  task automatic fail(string what);
    errors++;
    if (errors <= 10) begin
      $display("ERROR %s cycle %0d: %s", NAME, cycle, what);
    end
  endtask

  // Compare before the edge
  always @(negedge clk) begin
    if (rst_n && !done) begin
      if (grant_valid !== reference_valid || grant !== reference_grant ||
          (reference_valid && grant_index !== reference_index)) begin
        fail($sformatf(
             "grant %b index %0d valid %b, hd_arb_rr %b index %0d valid %b",
             grant,
             grant_index,
             grant_valid,
             reference_grant,
             reference_index,
             reference_valid
             ));
      end else if (grant_valid && grant_data !== request_data[grant_index]) begin
        fail($sformatf(
             "data %h for requester %0d, which offers %h",
             grant_data,
             grant_index,
             request_data[grant_index]
             ));
      end
      if (advance) begin
        grants++;
      end
    end
  end

  // Requests: some held until granted, the rest redrawn every cycle, at a
  // density that sweeps from sparse to full
  always @(negedge clk) begin
    if (!rst_n) begin
      request <= '0;
      request_data <= '0;
      advance_draw <= 1'b0;
      sticky <= '0;
      cycle <= 0;
      done <= 1'b0;
    end else if (!done) begin
      logic [N-1:0] next_request;
      cycle <= cycle + 1;
      density = (cycle / 500) % 9;
      for (int requester = 0; requester < N; requester++) begin
        if (sticky[requester] && !(grant[requester] && advance)) begin
          next_request[requester] = request[requester];
        end else begin
          next_request[requester] = ($urandom_range(7) < density);
        end
        request_data[requester] <= WIDTH'({$urandom(), $urandom()});
      end
      for (int requester = 0; requester < N; requester++) begin
        sticky[requester] <= ($urandom_range(1) == 0);
      end
      request <= next_request;
      advance_draw <= ($urandom_range(3) != 0);
      done <= cycle + 1 >= CYCLES;
    end
  end

endmodule
