// =============================================================================
// hd_tb_axil_chk.sv: AXI4-Lite register port and reset checks
// =============================================================================

`timescale 1ns / 1ps

// The block is the slave. Every access answers OKAY, because unmapped and
// read-only addresses are specified to answer OKAY too.
module hd_tb_axil_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        awvalid,
    input logic        awready,
    input logic [11:0] awaddr,
    input logic        wvalid,
    input logic        wready,
    input logic [31:0] wdata,
    input logic [ 3:0] wstrb,
    input logic        bvalid,
    input logic        bready,
    input logic [ 1:0] bresp,
    input logic        arvalid,
    input logic        arready,
    input logic [11:0] araddr,
    input logic        rvalid,
    input logic        rready,
    input logic [31:0] rdata,
    input logic [ 1:0] rresp
);

  // Transfers accepted per channel since reset
  longint aw_count;
  longint w_count;
  longint b_count;
  longint ar_count;
  longint r_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      aw_count <= aw_count + longint'(awvalid && awready);
      w_count  <= w_count + longint'(wvalid && wready);
      b_count  <= b_count + longint'(bvalid && bready);
      ar_count <= ar_count + longint'(arvalid && arready);
      r_count  <= r_count + longint'(rvalid && rready);
    end
  end

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  logic [9:0] handshakes;
  logic       rst_n_last;
  logic       reset_ended;

  // First cycle with rst_n high after a cycle with it low
  always @(posedge clk) begin
    rst_n_last <= rst_n;
  end

  assign reset_ended = rst_n && !rst_n_last;

  assign handshakes = {
    awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready
  };

  // Valid offered and not taken
  logic aw_wait;
  logic w_wait;
  logic ar_wait;
  logic b_wait;
  logic r_wait;

  assign aw_wait = awvalid && !awready;
  assign w_wait  = wvalid && !wready;
  assign ar_wait = arvalid && !arready;
  assign b_wait  = bvalid && !bready;
  assign r_wait  = rvalid && !rready;

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(handshakes))
  else $error("register port: valid or ready unknown");

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) aw_wait |=> awvalid && $stable(awaddr))
  else $error("register port: AW dropped or changed before awready");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) w_wait |=> wvalid && $stable({wdata, wstrb}))
  else $error("register port: W dropped or changed before wready");

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) ar_wait |=> arvalid && $stable(araddr))
  else $error("register port: AR dropped or changed before arready");

  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n) b_wait |=> bvalid && $stable(bresp))
  else $error("register port: B dropped or changed before bready");

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n) r_wait |=> rvalid && $stable({rdata, rresp}))
  else $error("register port: R dropped or changed before rready");

  a_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awaddr[1:0] == 2'b00)
  else $error("register port: unaligned write address");

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> araddr[1:0] == 2'b00)
  else $error("register port: unaligned read address");

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  a_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvalid |-> aw_count > b_count && w_count > b_count)
  else $error("register port: write response before its address and data");

  a_r_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> ar_count > r_count)
  else $error("register port: read data before its address");

  a_b_okay :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> bresp == 2'b00)
  else $error("register port: write response %0d is not OKAY", bresp);

  a_r_okay :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rresp == 2'b00)
  else $error("register port: read response %0d is not OKAY", rresp);

  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> !$isunknown(rdata))
  else $error("register port: read data unknown");

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !awready && !wready && !arready)
  else $error("register port: ready high while rst_n low");

  a_no_access_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(awvalid && awready) && !(wvalid && wready) &&
      !(arvalid && arready))
  else $error("register port: access accepted while rst_n low");

  a_no_response_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(bvalid && bready) && !(rvalid && rready))
  else $error("register port: response accepted while rst_n low");

  a_accept_after_reset :
  assert property (@(posedge clk) reset_ended |=> (!awvalid || awready) && (!wvalid || wready) &&
      (!arvalid || arready))
  else $error("register port: access of the first cycle after reset not taken one cycle later");

endmodule
