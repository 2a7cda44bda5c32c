// =============================================================================
// hd_tb_axi_chk.sv: AXI4 master port protocol and reset checks
// =============================================================================

`timescale 1ns / 1ps

// The block is the master. Burst lengths are in beats; DEPTH bounds the
// bursts the checker tracks per ID and in the write address order.
module hd_tb_axi_chk #(
    parameter int ADDR_W          = 40,
    parameter int DATA_W          = 512,
    parameter int ID_W            = 8,
    parameter int MAX_READ_BEATS  = 4,
    parameter int MAX_WRITE_BEATS = 1,
    parameter int DEPTH           = 64
) (
    input logic                clk,
    input logic                rst_n,
    input logic                awvalid,
    input logic                awready,
    input logic [    ID_W-1:0] awid,
    input logic [  ADDR_W-1:0] awaddr,
    input logic [         7:0] awlen,
    input logic [         2:0] awsize,
    input logic [         1:0] awburst,
    input logic                wvalid,
    input logic                wready,
    input logic [  DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic                wlast,
    input logic                bvalid,
    input logic                bready,
    input logic [    ID_W-1:0] bid,
    input logic [         1:0] bresp,
    input logic                arvalid,
    input logic                arready,
    input logic [    ID_W-1:0] arid,
    input logic [  ADDR_W-1:0] araddr,
    input logic [         7:0] arlen,
    input logic [         2:0] arsize,
    input logic [         1:0] arburst,
    input logic                rvalid,
    input logic                rready,
    input logic [    ID_W-1:0] rid,
    input logic [  DATA_W-1:0] rdata,
    input logic [         1:0] rresp,
    input logic                rlast
);

  localparam int IDS = 1 << ID_W;
  localparam int BYTES = DATA_W / 8;
  localparam logic [2:0] SIZE = 3'($clog2(BYTES));
  localparam logic [1:0] INCR = 2'b01;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = PTR_W + 1;

  wire aw_go = awvalid && awready;
  wire w_go = wvalid && wready;
  wire ar_go = arvalid && arready;
  wire r_go = rvalid && rready;
  wire b_go = bvalid && bready;

  function automatic bit crosses_4k(logic [11:0] offset, logic [7:0] len);
    return int'(offset) + (int'(len) + 1) * BYTES > 4096;
  endfunction

  // ---------------------------------------------------------------------------
  // Write tracking
  // ---------------------------------------------------------------------------

  // Accepted write addresses wait in order for their data, and data bursts
  // that finish first wait for their address with their beat count
  logic [        7:0] aw_len      [DEPTH];
  logic [   ID_W-1:0] aw_id       [DEPTH];
  logic [  PTR_W-1:0] aw_head;
  logic [  PTR_W-1:0] aw_tail;
  logic [COUNT_W-1:0] aw_count;
  logic [        8:0] early_beats [DEPTH];
  logic [  PTR_W-1:0] early_head;
  logic [  PTR_W-1:0] early_tail;
  logic [COUNT_W-1:0] early_count;
  logic [        8:0] w_beat;
  int                 b_owed      [  IDS];
  logic               w_len_known;
  logic [        7:0] w_len;
  logic [   ID_W-1:0] w_id;

  // Length and ID of the burst the current data beat belongs to, when known
  assign w_len_known = aw_count != 0 || aw_go;
  assign w_len = (aw_count != 0) ? aw_len[aw_head] : awlen;
  assign w_id = (aw_count != 0) ? aw_id[aw_head] : awid;

  // Per-ID counts change more than once in a cycle, so they are updated in place
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_head     <= '0;
      aw_tail     <= '0;
      aw_count    <= '0;
      early_head  <= '0;
      early_tail  <= '0;
      early_count <= '0;
      w_beat      <= '0;
      for (int id = 0; id < IDS; id++) begin
        b_owed[id] = 0;
      end
    end else begin
      automatic int aw_delta = 0;
      automatic int early_delta = 0;
      automatic bit aw_used_now = 1'b0;

      // Data beat: completes a burst on wlast
      if (w_go) begin
        w_beat <= wlast ? '0 : w_beat + 1'b1;
        if (wlast) begin
          if (w_len_known && early_count == 0) begin
            b_owed[w_id] = b_owed[w_id] + 1;
            if (aw_count != 0) begin
              aw_head <= aw_head + 1'b1;
              aw_delta = -1;
            end else begin
              aw_used_now = 1'b1;
            end
          end else begin
            early_beats[early_tail] <= w_beat + 1'b1;
            early_tail <= early_tail + 1'b1;
            early_delta = 1;
          end
        end
      end

      // Address: pairs with the oldest early data burst, or waits
      if (aw_go && !aw_used_now) begin
        if (early_count != 0) begin
          b_owed[awid] = b_owed[awid] + 1;
          early_head <= early_head + 1'b1;
          early_delta = early_delta - 1;
        end else begin
          aw_len[aw_tail] <= awlen;
          aw_id[aw_tail] <= awid;
          aw_tail <= aw_tail + 1'b1;
          aw_delta = aw_delta + 1;
        end
      end
      if (b_go) begin
        b_owed[bid] = b_owed[bid] - 1;
      end
      aw_count    <= COUNT_W'(int'(aw_count) + aw_delta);
      early_count <= COUNT_W'(int'(early_count) + early_delta);
    end
  end
  /* verilator lint_on BLKSEQ */

  // ---------------------------------------------------------------------------
  // Read tracking
  // ---------------------------------------------------------------------------

  logic [      7:0] ar_len [IDS] [DEPTH];
  logic [PTR_W-1:0] ar_head[IDS];
  logic [PTR_W-1:0] ar_tail[IDS];
  int               ar_open[IDS];
  logic [      8:0] r_beat [IDS];

  // Per-ID counts change more than once in a cycle, so they are updated in place
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        ar_head[id] <= '0;
        ar_tail[id] <= '0;
        ar_open[id] = 0;
        r_beat[id] <= '0;
      end
    end else begin
      if (ar_go) begin
        ar_len[arid][ar_tail[arid]] <= arlen;
        ar_tail[arid] <= ar_tail[arid] + 1'b1;
        ar_open[arid] = ar_open[arid] + 1;
      end
      if (r_go) begin
        r_beat[rid] <= rlast ? '0 : r_beat[rid] + 1'b1;
        if (rlast) begin
          ar_head[rid] <= ar_head[rid] + 1'b1;
          ar_open[rid] = ar_open[rid] - 1;
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  localparam int AX_W = ID_W + ADDR_W + 13;
  localparam int W_W = DATA_W + DATA_W / 8 + 1;
  localparam int R_W = ID_W + DATA_W + 3;

  logic [AX_W-1:0] aw_payload;
  logic [ W_W-1:0] w_payload;
  logic [ID_W+1:0] b_payload;
  logic [AX_W-1:0] ar_payload;
  logic [ R_W-1:0] r_payload;
  logic            aw_form_ok;
  logic            ar_form_ok;

  assign aw_payload = {awid, awaddr, awlen, awsize, awburst};
  assign w_payload = {wdata, wstrb, wlast};
  assign b_payload = {bid, bresp};
  assign ar_payload = {arid, araddr, arlen, arsize, arburst};
  assign r_payload = {rid, rdata, rresp, rlast};
  assign aw_form_ok = !$isunknown(
      aw_payload
  ) && awsize == SIZE && awburst == INCR && int'(awlen) < MAX_WRITE_BEATS && !crosses_4k(
      awaddr[11:0], awlen
  );
  assign ar_form_ok = !$isunknown(
      ar_payload
  ) && arsize == SIZE && arburst == INCR && int'(arlen) < MAX_READ_BEATS && !crosses_4k(
      araddr[11:0], arlen
  );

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

  a_valids_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({awvalid, wvalid, arvalid}))
  else $error("AXI: master valid unknown");

  a_readies_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({bready, rready}))
  else $error("AXI: master ready unknown");

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) aw_wait |=> awvalid && $stable(aw_payload))
  else $error("AXI: AW dropped or changed before awready");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) w_wait |=> wvalid && $stable(w_payload))
  else $error("AXI: W dropped or changed before wready");

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) ar_wait |=> arvalid && $stable(ar_payload))
  else $error("AXI: AR dropped or changed before arready");

  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n) b_wait |=> bvalid && $stable(b_payload))
  else $error("AXI: B dropped or changed before bready");

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n) r_wait |=> rvalid && $stable(r_payload))
  else $error("AXI: R dropped or changed before rready");

  // ---------------------------------------------------------------------------
  // Bursts
  // ---------------------------------------------------------------------------

  a_aw_form :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> aw_form_ok)
  else
    $error(
        "AXI: write burst addr %h len %0d size %0d burst %0d out of the port's rules",
        awaddr,
        awlen,
        awsize,
        awburst
    );

  a_ar_form :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> ar_form_ok)
  else
    $error(
        "AXI: read burst addr %h len %0d size %0d burst %0d out of the port's rules",
        araddr,
        arlen,
        arsize,
        arburst
    );

  a_w_known :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> !$isunknown({wstrb, wlast}))
  else $error("AXI: wstrb or wlast unknown with wvalid");

  a_wlast_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_go && w_len_known && early_count == 0 |-> wlast == (w_beat == {1'b0, w_len}))
  else $error("AXI: wlast %0b on beat %0d of a %0d-beat write", wlast, w_beat, int'(w_len) + 1);

  a_early_data_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_go && early_count != 0 |-> early_beats[early_head] == {1'b0, awlen} + 9'd1)
  else $error("AXI: write data burst of %0d beats for awlen %0d", early_beats[early_head], awlen);

  a_early_data_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_go && !w_len_known |-> int'(w_beat) < MAX_WRITE_BEATS)
  else $error("AXI: write data ahead of its address runs past the burst limit");

  a_write_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_count < COUNT_W'(DEPTH) && early_count < COUNT_W'(DEPTH))
  else $error("AXI checker: more than %0d writes wait for data or address", DEPTH);

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_go |-> b_owed[bid] > 0)
  else $error("AXI: write response for ID %h with no completed write", bid);

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) r_go |-> ar_open[rid] > 0)
  else $error("AXI: read data for ID %h with no open read", rid);

  a_rlast_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_go && ar_open[rid] > 0 |-> rlast == (r_beat[rid] == {1'b0, ar_len[rid][ar_head[rid]]}))
  else $error("AXI: rlast %0b on beat %0d of ID %h", rlast, r_beat[rid], rid);

  a_read_depth :
  assert property (@(posedge clk) disable iff (!rst_n) ar_go |-> ar_open[arid] < DEPTH)
  else $error("AXI checker: more than %0d reads open on ID %h", DEPTH, arid);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  a_master_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !awvalid && !wvalid && !arvalid)
  else $error("AXI: master valid high while rst_n low");

  a_no_response_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(bvalid && bready) && !(rvalid && rready))
  else $error("AXI: response accepted while rst_n low");

endmodule
