// =============================================================================
// tb_mem_pick.sv: data-carrying arbiter grants and data
// =============================================================================

module tb_mem_pick;

  localparam int CONFIGS = 5;
  localparam int WATCHDOG_CYCLES = 100000;
  localparam int SIZES[CONFIGS] = '{1, 5, 100, 128, 128};
  localparam int WIDTHS[CONFIGS] = '{2, 3, 7, 34, 62};
  localparam int MIN_GRANTS = 5000;

  logic               clk;
  logic               rst_n;
  logic [CONFIGS-1:0] done;
  int                 errors[CONFIGS];
  int                 grants[CONFIGS];
  int                 cycle;

  initial clk = 1'b0;
  always #1 clk = !clk;

  for (genvar config_index = 0; config_index < CONFIGS; config_index++) begin : g_config
    tb_mem_pick_tester #(
        .N    (SIZES[config_index]),
        .WIDTH(WIDTHS[config_index]),
        .NAME ($sformatf("N=%0d WIDTH=%0d", SIZES[config_index], WIDTHS[config_index]))
    ) u_tester (
        .clk   (clk),
        .rst_n (rst_n),
        .done  (done[config_index]),
        .errors(errors[config_index]),
        .grants(grants[config_index])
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
    int thin;
    cycle++;
    if (rst_n && (&done || cycle > WATCHDOG_CYCLES)) begin
      total_errors = 0;
      thin = 0;
      for (int index = 0; index < CONFIGS; index++) begin
        total_errors += errors[index];
        $display("N=%0d WIDTH=%0d: %0d grants, %0d errors", SIZES[index], WIDTHS[index],
                 grants[index], errors[index]);
        if (grants[index] < MIN_GRANTS) begin
          thin++;
        end
      end
      if (!(&done)) begin
        $display("RESULT: FAIL mem_pick watchdog after %0d cycles", cycle);
      end else if (total_errors != 0) begin
        $display("RESULT: FAIL mem_pick %0d errors", total_errors);
      end else if (thin != 0) begin
        $display("RESULT: FAIL mem_pick %0d configurations too thinly exercised", thin);
      end else begin
        $display("RESULT: PASS mem_pick");
      end
      $finish;
    end
  end

endmodule
