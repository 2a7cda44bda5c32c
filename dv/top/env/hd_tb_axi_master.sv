// =============================================================================
// hd_tb_axi_master.sv: AXI4 master for the environment self-test
// =============================================================================

`timescale 1ns / 1ps

module hd_tb_axi_master #(
    parameter int ADDR_W = 40,
    parameter int DATA_W = 512,
    parameter int ID_W   = 8
) (
    input  logic                clk,
    input  logic                rst_n,
    input  int                  ready_pct,
    input  int                  gap_pct,
    output logic                awvalid,
    input  logic                awready,
    output logic [    ID_W-1:0] awid,
    output logic [  ADDR_W-1:0] awaddr,
    output logic [         7:0] awlen,
    output logic [         2:0] awsize,
    output logic [         1:0] awburst,
    output logic                wvalid,
    input  logic                wready,
    output logic [  DATA_W-1:0] wdata,
    output logic [DATA_W/8-1:0] wstrb,
    output logic                wlast,
    input  logic                bvalid,
    output logic                bready,
    input  logic [    ID_W-1:0] bid,
    input  logic [         1:0] bresp,
    output logic                arvalid,
    input  logic                arready,
    output logic [    ID_W-1:0] arid,
    output logic [  ADDR_W-1:0] araddr,
    output logic [         7:0] arlen,
    output logic [         2:0] arsize,
    output logic [         1:0] arburst,
    input  logic                rvalid,
    output logic                rready,
    input  logic [    ID_W-1:0] rid,
    input  logic [  DATA_W-1:0] rdata,
    input  logic [         1:0] rresp,
    input  logic                rlast
);
  import hd_tb_pkg::*;

  localparam int IDS = 1 << ID_W;
  localparam logic [2:0] SIZE = 3'($clog2(DATA_W / 8));

  // Valids and readies are gated with rst_n, as the block's own are, so no
  // transfer happens in the first cycle of a reset
  logic awvalid_q;
  logic wvalid_q;
  logic arvalid_q;
  logic bready_q;
  logic rready_q;

  assign awvalid = awvalid_q && rst_n;
  assign wvalid  = wvalid_q && rst_n;
  assign arvalid = arvalid_q && rst_n;
  assign bready  = bready_q && rst_n;
  assign rready  = rready_q && rst_n;

  hd_axi_burst aw_queue          [  $];
  hd_axi_burst w_queue           [  $];
  hd_axi_burst ar_queue          [  $];
  hd_axi_burst read_wait         [IDS] [$];
  hd_axi_burst write_wait        [IDS] [$];
  hd_axi_burst all_open          [  $];
  hd_axi_burst w_current;
  hd_axi_burst beat_owner;
  int          w_beat;
  longint      issued;
  int          reordered;
  int          stray_responses;
  // When set, a write address waits until all of its data was accepted
  bit          data_first = 1'b0;

  initial begin
    awvalid_q = 1'b0;
    wvalid_q  = 1'b0;
    bready_q  = 1'b0;
    arvalid_q = 1'b0;
    rready_q  = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  function automatic hd_axi_burst make_burst(int id, bit [63:0] addr, int beats, bit is_write);
    hd_axi_burst burst = new();
    burst.id       = id;
    burst.addr     = addr;
    burst.beats    = beats;
    burst.is_write = is_write;
    burst.issue_ps = now_ps();
    burst.order    = issued++;
    all_open.push_back(burst);
    return burst;
  endfunction

  // A burst ends done; aborted is set when a reset dropped it
  task automatic wait_done(hd_axi_burst burst);
    while (!burst.done) begin
      @(posedge clk);
    end
  endtask

  task automatic write(int id, bit [63:0] addr, bit [AXI_MAX_DATA_W-1:0] data[$],
                       bit [AXI_MAX_STRB_W-1:0] strobes[$], output hd_axi_burst burst);
    burst      = make_burst(id, addr, data.size(), 1'b1);
    burst.data = data;
    burst.strb = strobes;
    aw_queue.push_back(burst);
    w_queue.push_back(burst);
    wait_done(burst);
  endtask

  task automatic read(int id, bit [63:0] addr, int beats, output hd_axi_burst burst);
    burst = make_burst(id, addr, beats, 1'b0);
    ar_queue.push_back(burst);
    wait_done(burst);
  endtask

  // A burst that completes while an older one of the same kind is open
  // counts as reordered
  function automatic void close_burst(hd_axi_burst burst);
    bit older = 1'b0;
    burst.done    = 1'b1;
    burst.done_ps = now_ps();
    for (int i = all_open.size() - 1; i >= 0; i--) begin
      if (all_open[i] == burst) begin
        all_open.delete(i);
      end else if (all_open[i].is_write == burst.is_write &&
                   all_open[i].order < burst.order && !all_open[i].done) begin
        older = 1'b1;
      end
    end
    if (older) begin
      reordered++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Address and data channels
  // ---------------------------------------------------------------------------

  // Model state is updated in place, and port outputs take nonblocking assignments
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
      wvalid_q  <= 1'b0;
      arvalid_q <= 1'b0;
      bready_q  <= 1'b0;
      rready_q  <= 1'b0;
      foreach (all_open[i]) begin
        all_open[i].aborted = 1'b1;
        all_open[i].done    = 1'b1;
      end
      all_open.delete();
      aw_queue.delete();
      w_queue.delete();
      ar_queue.delete();
      for (int id = 0; id < IDS; id++) begin
        read_wait[id].delete();
        write_wait[id].delete();
      end
      w_current = null;
    end else begin
      if (awvalid_q && awready) begin
        awvalid_q <= 1'b0;
      end
      if ((!awvalid_q || awready) && aw_queue.size() > 0 && $urandom_range(
              99
          ) >= gap_pct && (!data_first || aw_queue[0].beats_sent == aw_queue[0].beats)) begin
        beat_owner = aw_queue.pop_front();
        write_wait[beat_owner.id].push_back(beat_owner);
        awvalid_q <= 1'b1;
        awid    <= ID_W'(beat_owner.id);
        awaddr  <= ADDR_W'(beat_owner.addr);
        awlen   <= 8'(beat_owner.beats - 1);
        awsize  <= SIZE;
        awburst <= AXI_INCR;
      end

      if (wvalid_q && wready) begin
        wvalid_q <= 1'b0;
        w_beat++;
        w_current.beats_sent++;
        if (w_beat == w_current.beats) begin
          w_current = null;
        end
      end
      if ((!wvalid_q || wready) && $urandom_range(99) >= gap_pct) begin
        if (w_current == null && w_queue.size() > 0) begin
          w_current = w_queue.pop_front();
          w_beat    = 0;
        end
        if (w_current != null) begin
          wvalid_q <= 1'b1;
          wdata <= DATA_W'(w_current.data[w_beat]);
          wstrb <= (DATA_W / 8)'(w_current.strb[w_beat]);
          wlast <= (w_beat == w_current.beats - 1);
        end
      end

      if (arvalid_q && arready) begin
        arvalid_q <= 1'b0;
      end
      if ((!arvalid_q || arready) && ar_queue.size() > 0 && $urandom_range(99) >= gap_pct) begin
        beat_owner = ar_queue.pop_front();
        read_wait[beat_owner.id].push_back(beat_owner);
        arvalid_q <= 1'b1;
        arid    <= ID_W'(beat_owner.id);
        araddr  <= ADDR_W'(beat_owner.addr);
        arlen   <= 8'(beat_owner.beats - 1);
        arsize  <= SIZE;
        arburst <= AXI_INCR;
      end

      // -----------------------------------------------------------------------
      // Responses
      // -----------------------------------------------------------------------

      if (rvalid && rready_q) begin
        if (read_wait[rid].size() == 0) begin
          stray_responses++;
        end else begin
          beat_owner = read_wait[rid][0];
          beat_owner.data.push_back(AXI_MAX_DATA_W'(rdata));
          beat_owner.resp.push_back(rresp);
          if (rlast) begin
            void'(read_wait[rid].pop_front());
            close_burst(beat_owner);
          end
        end
      end
      if (bvalid && bready_q) begin
        if (write_wait[bid].size() == 0) begin
          stray_responses++;
        end else begin
          beat_owner = write_wait[bid].pop_front();
          beat_owner.resp.push_back(bresp);
          close_burst(beat_owner);
        end
      end
      rready_q <= ($urandom_range(99) < ready_pct);
      bready_q <= ($urandom_range(99) < ready_pct);
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
