// =============================================================================
// tb_seg_order_many.sv: segment store test, dropped frames in sequence order
// on every read-back slot at once
// =============================================================================

// Every read-back slot reads back at once, so the slots that turn wide reach
// WIDE_SLOTS and the last waits for another to finish. The count is read
// here, so that seg_tb takes no signal of the wide slots.
module tb_seg_order_many;
  seg_tb #(
      .TEST        ("seg_order_many"),
      .MODE        (16),
      .ENGINES_USED(20),
      .FLOWS       (60)
  ) u_tb ();

  int     peak_wide = 0;
  longint wide_waits = 0;

  always @(posedge u_tb.clk) begin
    if (u_tb.rst_n && int'(u_tb.u_dut.u_readback.u_read.wide_count) > peak_wide) begin
      peak_wide = int'(u_tb.u_dut.u_readback.u_read.wide_count);
    end
    if (u_tb.rst_n && u_tb.u_dut.u_readback.u_read.walk == 4'd4 &&
        u_tb.u_dut.u_readback.u_read.wide_wait) begin
      wide_waits++;
    end
  end

  final begin
    $display("seg_order_many: peak %0d wide slots, %0d cycles waiting to widen", peak_wide,
             wide_waits);
    if (peak_wide != hd_seg_pkg::WIDE_SLOTS || wide_waits == 0) begin
      $display("RESULT: FAIL seg_order_many wide slots");
    end
  end
endmodule
