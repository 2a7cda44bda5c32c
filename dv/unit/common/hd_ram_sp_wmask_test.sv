// =============================================================================
// hd_ram_sp_wmask_test.sv: masked single-port RAM against an array model
// =============================================================================

module hd_ram_sp_wmask_test;

  localparam int CONFIGS = 5;
  localparam int WATCHDOG_CYCLES = 100000;
  localparam int WIDTHS[CONFIGS] = '{32, 64, 80, 16, 24};
  localparam int DEPTHS[CONFIGS] = '{64, 512, 2048, 4096, 100};
  localparam int MASKS[CONFIGS] = '{4, 8, 2, 2, 3};

  logic clk;
  logic rst_n;
  logic [CONFIGS-1:0] done;
  int errors[CONFIGS];
  int compared[CONFIGS];

  int cycle;

  initial clk = 1'b0;
  always #1 clk = !clk;

  for (genvar config_index = 0; config_index < CONFIGS; config_index++) begin : g_config
    hd_ram_sp_tester #(
        .WIDTH(WIDTHS[config_index]),
        .DEPTH(DEPTHS[config_index]),
        .MASK_WIDTH(MASKS[config_index]),
        .MASKED(1'b1),
        .NAME($sformatf("%0dx%0d", WIDTHS[config_index], DEPTHS[config_index]))
    ) u_tester (
        .clk   (clk),
        .rst_n (rst_n),
        .done  (done[config_index]),
        .errors(errors[config_index]),

        .compared(compared[config_index])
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
        $display("%0dx%0d: %0d compared, %0d errors", WIDTHS[index], DEPTHS[index],
                 compared[index], errors[index]);
        if (compared[index] < 5000) begin
          thin++;
        end
      end
      if (!(&done)) begin
        $display("RESULT: FAIL hd_ram_sp_wmask_test watchdog after %0d cycles", cycle);
      end else if (total_errors != 0) begin
        $display("RESULT: FAIL hd_ram_sp_wmask_test %0d errors", total_errors);
      end else if (thin != 0) begin
        $display("RESULT: FAIL hd_ram_sp_wmask_test %0d configurations too thinly exercised", thin);
      end else begin
        $display("RESULT: PASS hd_ram_sp_wmask_test");
      end
      $finish;
    end
  end

endmodule
