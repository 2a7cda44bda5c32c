// =============================================================================
// hd_tb_axis_chk.sv: AXI4-Stream protocol and reset checks
// =============================================================================

`timescale 1ns / 1ps

// DUT_IS_SLAVE selects the reset rules of the block's side: a slave keeps
// tready low in reset and accepts in the first cycle after it, and a master
// keeps tvalid low in reset. FRAME_USER requires TUSER to hold its value over
// every beat of a frame.
module hd_tb_axis_chk #(
    parameter int DATA_W       = 512,
    parameter int USER_W       = 64,
    parameter bit DUT_IS_SLAVE = 1'b1,
    parameter bit FRAME_USER   = 1'b0
) (
    input logic                clk,
    input logic                rst_n,
    input logic                tvalid,
    input logic                tready,
    input logic [  DATA_W-1:0] tdata,
    input logic [DATA_W/8-1:0] tkeep,
    input logic                tlast,
    input logic [  USER_W-1:0] tuser
);

  logic                            in_frame;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only when FRAME_USER is set
  logic [              USER_W-1:0] frame_user;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [DATA_W+DATA_W/8+USER_W:0] payload;

  logic [       DATA_W/8+USER_W:0] sideband;

  assign payload  = {tdata, tkeep, tlast, tuser};
  assign sideband = {tkeep, tlast, tuser};

  always @(posedge clk) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
    end else if (tvalid && tready) begin
      in_frame <= !tlast;
      if (!in_frame) begin
        frame_user <= tuser;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid) && !$isunknown(tready))
  else $error("stream: tvalid or tready unknown");

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else $error("stream: tvalid dropped before tready");

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(payload))
  else $error("stream: payload changed while stalled");

  a_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(sideband))
  else $error("stream: tkeep, tlast or tuser unknown with tvalid");

  // ---------------------------------------------------------------------------
  // Byte enables
  // ---------------------------------------------------------------------------

  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tlast |-> &tkeep)
  else $error("stream: tkeep %h not all ones before the last beat", tkeep);

  a_keep_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid && tlast |-> tkeep != '0 && (tkeep & (tkeep + 1'b1)) == '0)
  else $error("stream: last tkeep %h empty or not contiguous from bit 0", tkeep);

  // ---------------------------------------------------------------------------
  // Frame user field
  // ---------------------------------------------------------------------------

  if (FRAME_USER) begin : g_frame_user
    a_user_per_frame :
    assert property (@(posedge clk) disable iff (!rst_n) tvalid && in_frame |-> tuser == frame_user)
    else $error("stream: tuser %h changed within a frame (first beat %h)", tuser, frame_user);
  end

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  a_no_transfer_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(tvalid && tready))
  else $error("stream: transfer while rst_n low");

  if (DUT_IS_SLAVE) begin : g_slave_reset
    a_ready_low_in_reset :
    assert property (@(posedge clk) !rst_n |-> !tready)
    else $error("stream: tready high while rst_n low");

    a_accept_after_reset :
    assert property (@(posedge clk) $rose(rst_n) && tvalid |-> tready)
    else $error("stream: beat not accepted in the first cycle after reset");
  end else begin : g_master_reset
    a_valid_low_in_reset :
    assert property (@(posedge clk) !rst_n |-> !tvalid)
    else $error("stream: tvalid high while rst_n low");
  end

endmodule
