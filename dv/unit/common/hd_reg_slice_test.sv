// =============================================================================
// hd_reg_slice_test.sv: register slice against a queue model
// =============================================================================

module hd_reg_slice_test;

  localparam int CONFIGS = 3;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam int WIDTHS[CONFIGS] = '{1, 8, 70};

  logic clk;
  logic rst_n;
  logic [CONFIGS-1:0] done;
  int errors[CONFIGS];
  int transfers[CONFIGS];
  int cycle;

  initial clk = 1'b0;
  always #1 clk = !clk;

  for (genvar config_index = 0; config_index < CONFIGS; config_index++) begin : g_config
    localparam int WIDTH = WIDTHS[config_index];

    logic             in_valid;
    logic             in_ready;
    logic [WIDTH-1:0] in_data;
    logic             out_valid;
    logic             out_ready;
    logic [WIDTH-1:0] out_data;

    hd_reg_slice #(
        .WIDTH(WIDTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data)
    );

    // The slice holds two entries and has no count
    hd_stream_tester #(
        .WIDTH    (WIDTH),
        .CAPACITY (2),
        .HAS_COUNT(1'b0),
        .VALID_LAG(0),
        .NAME     ($sformatf("hd_reg_slice %0d", WIDTH))
    ) u_tester (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (2'd0),
        .done     (done[config_index]),
        .errors   (errors[config_index]),
        .transfers(transfers[config_index])
    );
  end

  // Reset, watchdog and result
  initial begin
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
  end

  always @(negedge clk) begin
    int total_errors;
    cycle++;
    if (rst_n && (&done || cycle > WATCHDOG_CYCLES)) begin
      total_errors = 0;
      for (int index = 0; index < CONFIGS; index++) begin
        total_errors += errors[index];
        $display("hd_reg_slice %0d: %0d transfers, %0d errors", WIDTHS[index], transfers[index],
                 errors[index]);
      end
      if (!(&done)) begin
        $display("RESULT: FAIL hd_reg_slice_test watchdog after %0d cycles", cycle);
      end else if (total_errors != 0) begin
        $display("RESULT: FAIL hd_reg_slice_test %0d errors", total_errors);
      end else begin
        $display("RESULT: PASS hd_reg_slice_test");
      end
      $finish;
    end
  end

endmodule
