// =============================================================================
// hd_tb_harness.sv: top testbench harness around hd_top
// =============================================================================

`timescale 1ns / 1ps

// A test instantiates the harness as h and drives it through the tasks and
// variables below. LOOPBACK puts the environment's own wire-through in place
// of the block for the environment self-test. The test name in result lines
// is TEST_NAME, or else the name of the enclosing module without "tb_".
//
// The table size is set at run time by the test's start-up. A nonzero
// TABLE_BUCKET_BITS is the only size that the start-up then accepts.
//
// A suite of tests shares one harness, and restart() brings it back to its
// start state before each test takes it over.
module hd_tb_harness #(
    parameter int     TABLE_BUCKET_BITS = 0,
    parameter longint MAX_CYCLES        = 2000000,
    parameter bit     LOOPBACK          = 1'b0,
    parameter string  TEST_NAME         = ""
);
  import hd_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Knobs, counters and results
  // ---------------------------------------------------------------------------

  int             tx_ready_pct = 100;
  int             rx_gap_pct = 0;
  bit             rx_line_rate = 1'b0;
  int             hbm_min_ns = 150;
  int             hbm_max_ns = 400;
  int             hbm_ready_pct = 100;
  int             host_min_ns = 50;
  int             host_max_ns = 200;
  int             host_ready_pct = 100;
  int             csr_delay_max = 3;
  int             csr_ready_pct = 70;

  longint         cycle_limit = MAX_CYCLES;
  int             table_bucket_bits = TABLE_BUCKET_BITS;

  longint         cycles;
  longint         rx_stall_cycles;
  longint         rx_beats;
  longint         tx_beats;
  int             irq_count;
  int             hbm_outstanding_reads;
  int             hbm_peak_outstanding_reads;

  hd_frame        tx_frames                  [$];
  hd_frame        rx_frames                  [$];
  int             id_by_ts                   [longint unsigned];
  string          test;

  // ---------------------------------------------------------------------------
  // Clock, reset and time
  // ---------------------------------------------------------------------------

  // The clock period is 2.353 ns, and clk is two-state so that time 0 has no
  // edge. The models leave reset one cycle before the
  // block, so whatever they have to offer reaches the block in its first cycle
  // out of reset. reset_left of -1 holds the reset until reset_dut is called.
  bit             clk;
  logic           rst_n;
  logic           model_rst_n;
  logic    [63:0] time_ns;
  int             reset_left;
  longint         watchdog;
  logic           irq_last;

  initial begin
    rst_n                      = 1'b0;
    model_rst_n                = 1'b0;
    time_ns                    = '0;
    reset_left                 = -1;
    watchdog                   = 0;
    irq_last                   = 1'b0;
    cycles                     = 0;
    rx_stall_cycles            = 0;
    rx_beats                   = 0;
    tx_beats                   = 0;
    irq_count                  = 0;
    hbm_outstanding_reads      = 0;
    hbm_peak_outstanding_reads = 0;
  end

  always begin
    #1.176 clk = 1'b1;
    #1.177 clk = 1'b0;
  end

  // Assertions start at the first clock edge, which finds the block in reset.
  // A part that Verilator compiles on its own evaluates once at time 0 with
  // its clock and reset inputs still at their random start values, so an
  // engine can see an edge out of reset there that the block never gets.
`ifdef VERILATOR
  initial $assertoff;

  always @(posedge clk) begin
    if (!rst_n) begin
      $asserton;
    end
  end
`endif

  always @(posedge clk) begin
    rst_n       <= (reset_left == 0);
    model_rst_n <= (reset_left == 0) || (reset_left == 1);
    if (reset_left > 0) begin
      reset_left <= reset_left - 1;
    end
    time_ns <= 64'($rtoi($realtime));
  end

  // ---------------------------------------------------------------------------
  // Block ports
  // ---------------------------------------------------------------------------

  logic         irq;
  logic         s_axis_rx_tvalid;
  logic         s_axis_rx_tready;
  logic [511:0] s_axis_rx_tdata;
  logic [ 63:0] s_axis_rx_tkeep;
  logic         s_axis_rx_tlast;
  logic [ 63:0] s_axis_rx_tuser;
  logic         m_axis_tx_tvalid;
  logic         m_axis_tx_tready;
  logic [511:0] m_axis_tx_tdata;
  logic [ 63:0] m_axis_tx_tkeep;
  logic         m_axis_tx_tlast;
  logic [ 64:0] m_axis_tx_tuser;
  logic         m_axi_hbm_awvalid;
  logic         m_axi_hbm_awready;
  logic [  7:0] m_axi_hbm_awid;
  logic [ 39:0] m_axi_hbm_awaddr;
  logic [  7:0] m_axi_hbm_awlen;
  logic [  2:0] m_axi_hbm_awsize;
  logic [  1:0] m_axi_hbm_awburst;
  logic         m_axi_hbm_wvalid;
  logic         m_axi_hbm_wready;
  logic [511:0] m_axi_hbm_wdata;
  logic [ 63:0] m_axi_hbm_wstrb;
  logic         m_axi_hbm_wlast;
  logic         m_axi_hbm_bvalid;
  logic         m_axi_hbm_bready;
  logic [  7:0] m_axi_hbm_bid;
  logic [  1:0] m_axi_hbm_bresp;
  logic         m_axi_hbm_arvalid;
  logic         m_axi_hbm_arready;
  logic [  7:0] m_axi_hbm_arid;
  logic [ 39:0] m_axi_hbm_araddr;
  logic [  7:0] m_axi_hbm_arlen;
  logic [  2:0] m_axi_hbm_arsize;
  logic [  1:0] m_axi_hbm_arburst;
  logic         m_axi_hbm_rvalid;
  logic         m_axi_hbm_rready;
  logic [  7:0] m_axi_hbm_rid;
  logic [511:0] m_axi_hbm_rdata;
  logic [  1:0] m_axi_hbm_rresp;
  logic         m_axi_hbm_rlast;
  logic         m_axi_host_awvalid;
  logic         m_axi_host_awready;
  logic [  3:0] m_axi_host_awid;
  logic [ 63:0] m_axi_host_awaddr;
  logic [  7:0] m_axi_host_awlen;
  logic [  2:0] m_axi_host_awsize;
  logic [  1:0] m_axi_host_awburst;
  logic         m_axi_host_wvalid;
  logic         m_axi_host_wready;
  logic [127:0] m_axi_host_wdata;
  logic [ 15:0] m_axi_host_wstrb;
  logic         m_axi_host_wlast;
  logic         m_axi_host_bvalid;
  logic         m_axi_host_bready;
  logic [  3:0] m_axi_host_bid;
  logic [  1:0] m_axi_host_bresp;
  logic         m_axi_host_arvalid;
  logic         m_axi_host_arready;
  logic [  3:0] m_axi_host_arid;
  logic [ 63:0] m_axi_host_araddr;
  logic [  7:0] m_axi_host_arlen;
  logic [  2:0] m_axi_host_arsize;
  logic [  1:0] m_axi_host_arburst;
  logic         m_axi_host_rvalid;
  logic         m_axi_host_rready;
  logic [  3:0] m_axi_host_rid;
  logic [127:0] m_axi_host_rdata;
  logic [  1:0] m_axi_host_rresp;
  logic         m_axi_host_rlast;
  logic         s_axil_csr_awvalid;
  logic         s_axil_csr_awready;
  logic [ 11:0] s_axil_csr_awaddr;
  logic         s_axil_csr_wvalid;
  logic         s_axil_csr_wready;
  logic [ 31:0] s_axil_csr_wdata;
  logic [  3:0] s_axil_csr_wstrb;
  logic         s_axil_csr_bvalid;
  logic         s_axil_csr_bready;
  logic [  1:0] s_axil_csr_bresp;
  logic         s_axil_csr_arvalid;
  logic         s_axil_csr_arready;
  logic [ 11:0] s_axil_csr_araddr;
  logic         s_axil_csr_rvalid;
  logic         s_axil_csr_rready;
  logic [ 31:0] s_axil_csr_rdata;
  logic [  1:0] s_axil_csr_rresp;

  if (LOOPBACK) begin : g_loopback
    hd_tb_loopback u_dut (
        .clk               (clk),
        .rst_n             (rst_n),
        .time_ns           (time_ns),
        .irq               (irq),
        .s_axis_rx_tvalid  (s_axis_rx_tvalid),
        .s_axis_rx_tready  (s_axis_rx_tready),
        .s_axis_rx_tdata   (s_axis_rx_tdata),
        .s_axis_rx_tkeep   (s_axis_rx_tkeep),
        .s_axis_rx_tlast   (s_axis_rx_tlast),
        .s_axis_rx_tuser   (s_axis_rx_tuser),
        .m_axis_tx_tvalid  (m_axis_tx_tvalid),
        .m_axis_tx_tready  (m_axis_tx_tready),
        .m_axis_tx_tdata   (m_axis_tx_tdata),
        .m_axis_tx_tkeep   (m_axis_tx_tkeep),
        .m_axis_tx_tlast   (m_axis_tx_tlast),
        .m_axis_tx_tuser   (m_axis_tx_tuser),
        .m_axi_hbm_awvalid (m_axi_hbm_awvalid),
        .m_axi_hbm_awready (m_axi_hbm_awready),
        .m_axi_hbm_awid    (m_axi_hbm_awid),
        .m_axi_hbm_awaddr  (m_axi_hbm_awaddr),
        .m_axi_hbm_awlen   (m_axi_hbm_awlen),
        .m_axi_hbm_awsize  (m_axi_hbm_awsize),
        .m_axi_hbm_awburst (m_axi_hbm_awburst),
        .m_axi_hbm_wvalid  (m_axi_hbm_wvalid),
        .m_axi_hbm_wready  (m_axi_hbm_wready),
        .m_axi_hbm_wdata   (m_axi_hbm_wdata),
        .m_axi_hbm_wstrb   (m_axi_hbm_wstrb),
        .m_axi_hbm_wlast   (m_axi_hbm_wlast),
        .m_axi_hbm_bvalid  (m_axi_hbm_bvalid),
        .m_axi_hbm_bready  (m_axi_hbm_bready),
        .m_axi_hbm_bid     (m_axi_hbm_bid),
        .m_axi_hbm_bresp   (m_axi_hbm_bresp),
        .m_axi_hbm_arvalid (m_axi_hbm_arvalid),
        .m_axi_hbm_arready (m_axi_hbm_arready),
        .m_axi_hbm_arid    (m_axi_hbm_arid),
        .m_axi_hbm_araddr  (m_axi_hbm_araddr),
        .m_axi_hbm_arlen   (m_axi_hbm_arlen),
        .m_axi_hbm_arsize  (m_axi_hbm_arsize),
        .m_axi_hbm_arburst (m_axi_hbm_arburst),
        .m_axi_hbm_rvalid  (m_axi_hbm_rvalid),
        .m_axi_hbm_rready  (m_axi_hbm_rready),
        .m_axi_hbm_rid     (m_axi_hbm_rid),
        .m_axi_hbm_rdata   (m_axi_hbm_rdata),
        .m_axi_hbm_rresp   (m_axi_hbm_rresp),
        .m_axi_hbm_rlast   (m_axi_hbm_rlast),
        .m_axi_host_awvalid(m_axi_host_awvalid),
        .m_axi_host_awready(m_axi_host_awready),
        .m_axi_host_awid   (m_axi_host_awid),
        .m_axi_host_awaddr (m_axi_host_awaddr),
        .m_axi_host_awlen  (m_axi_host_awlen),
        .m_axi_host_awsize (m_axi_host_awsize),
        .m_axi_host_awburst(m_axi_host_awburst),
        .m_axi_host_wvalid (m_axi_host_wvalid),
        .m_axi_host_wready (m_axi_host_wready),
        .m_axi_host_wdata  (m_axi_host_wdata),
        .m_axi_host_wstrb  (m_axi_host_wstrb),
        .m_axi_host_wlast  (m_axi_host_wlast),
        .m_axi_host_bvalid (m_axi_host_bvalid),
        .m_axi_host_bready (m_axi_host_bready),
        .m_axi_host_bid    (m_axi_host_bid),
        .m_axi_host_bresp  (m_axi_host_bresp),
        .m_axi_host_arvalid(m_axi_host_arvalid),
        .m_axi_host_arready(m_axi_host_arready),
        .m_axi_host_arid   (m_axi_host_arid),
        .m_axi_host_araddr (m_axi_host_araddr),
        .m_axi_host_arlen  (m_axi_host_arlen),
        .m_axi_host_arsize (m_axi_host_arsize),
        .m_axi_host_arburst(m_axi_host_arburst),
        .m_axi_host_rvalid (m_axi_host_rvalid),
        .m_axi_host_rready (m_axi_host_rready),
        .m_axi_host_rid    (m_axi_host_rid),
        .m_axi_host_rdata  (m_axi_host_rdata),
        .m_axi_host_rresp  (m_axi_host_rresp),
        .m_axi_host_rlast  (m_axi_host_rlast),
        .s_axil_csr_awvalid(s_axil_csr_awvalid),
        .s_axil_csr_awready(s_axil_csr_awready),
        .s_axil_csr_awaddr (s_axil_csr_awaddr),
        .s_axil_csr_wvalid (s_axil_csr_wvalid),
        .s_axil_csr_wready (s_axil_csr_wready),
        .s_axil_csr_wdata  (s_axil_csr_wdata),
        .s_axil_csr_wstrb  (s_axil_csr_wstrb),
        .s_axil_csr_bvalid (s_axil_csr_bvalid),
        .s_axil_csr_bready (s_axil_csr_bready),
        .s_axil_csr_bresp  (s_axil_csr_bresp),
        .s_axil_csr_arvalid(s_axil_csr_arvalid),
        .s_axil_csr_arready(s_axil_csr_arready),
        .s_axil_csr_araddr (s_axil_csr_araddr),
        .s_axil_csr_rvalid (s_axil_csr_rvalid),
        .s_axil_csr_rready (s_axil_csr_rready),
        .s_axil_csr_rdata  (s_axil_csr_rdata),
        .s_axil_csr_rresp  (s_axil_csr_rresp)
    );
  end else begin : g_block
    hd_top u_dut (
        .clk               (clk),
        .rst_n             (rst_n),
        .time_ns           (time_ns),
        .irq               (irq),
        .s_axis_rx_tvalid  (s_axis_rx_tvalid),
        .s_axis_rx_tready  (s_axis_rx_tready),
        .s_axis_rx_tdata   (s_axis_rx_tdata),
        .s_axis_rx_tkeep   (s_axis_rx_tkeep),
        .s_axis_rx_tlast   (s_axis_rx_tlast),
        .s_axis_rx_tuser   (s_axis_rx_tuser),
        .m_axis_tx_tvalid  (m_axis_tx_tvalid),
        .m_axis_tx_tready  (m_axis_tx_tready),
        .m_axis_tx_tdata   (m_axis_tx_tdata),
        .m_axis_tx_tkeep   (m_axis_tx_tkeep),
        .m_axis_tx_tlast   (m_axis_tx_tlast),
        .m_axis_tx_tuser   (m_axis_tx_tuser),
        .m_axi_hbm_awvalid (m_axi_hbm_awvalid),
        .m_axi_hbm_awready (m_axi_hbm_awready),
        .m_axi_hbm_awid    (m_axi_hbm_awid),
        .m_axi_hbm_awaddr  (m_axi_hbm_awaddr),
        .m_axi_hbm_awlen   (m_axi_hbm_awlen),
        .m_axi_hbm_awsize  (m_axi_hbm_awsize),
        .m_axi_hbm_awburst (m_axi_hbm_awburst),
        .m_axi_hbm_wvalid  (m_axi_hbm_wvalid),
        .m_axi_hbm_wready  (m_axi_hbm_wready),
        .m_axi_hbm_wdata   (m_axi_hbm_wdata),
        .m_axi_hbm_wstrb   (m_axi_hbm_wstrb),
        .m_axi_hbm_wlast   (m_axi_hbm_wlast),
        .m_axi_hbm_bvalid  (m_axi_hbm_bvalid),
        .m_axi_hbm_bready  (m_axi_hbm_bready),
        .m_axi_hbm_bid     (m_axi_hbm_bid),
        .m_axi_hbm_bresp   (m_axi_hbm_bresp),
        .m_axi_hbm_arvalid (m_axi_hbm_arvalid),
        .m_axi_hbm_arready (m_axi_hbm_arready),
        .m_axi_hbm_arid    (m_axi_hbm_arid),
        .m_axi_hbm_araddr  (m_axi_hbm_araddr),
        .m_axi_hbm_arlen   (m_axi_hbm_arlen),
        .m_axi_hbm_arsize  (m_axi_hbm_arsize),
        .m_axi_hbm_arburst (m_axi_hbm_arburst),
        .m_axi_hbm_rvalid  (m_axi_hbm_rvalid),
        .m_axi_hbm_rready  (m_axi_hbm_rready),
        .m_axi_hbm_rid     (m_axi_hbm_rid),
        .m_axi_hbm_rdata   (m_axi_hbm_rdata),
        .m_axi_hbm_rresp   (m_axi_hbm_rresp),
        .m_axi_hbm_rlast   (m_axi_hbm_rlast),
        .m_axi_host_awvalid(m_axi_host_awvalid),
        .m_axi_host_awready(m_axi_host_awready),
        .m_axi_host_awid   (m_axi_host_awid),
        .m_axi_host_awaddr (m_axi_host_awaddr),
        .m_axi_host_awlen  (m_axi_host_awlen),
        .m_axi_host_awsize (m_axi_host_awsize),
        .m_axi_host_awburst(m_axi_host_awburst),
        .m_axi_host_wvalid (m_axi_host_wvalid),
        .m_axi_host_wready (m_axi_host_wready),
        .m_axi_host_wdata  (m_axi_host_wdata),
        .m_axi_host_wstrb  (m_axi_host_wstrb),
        .m_axi_host_wlast  (m_axi_host_wlast),
        .m_axi_host_bvalid (m_axi_host_bvalid),
        .m_axi_host_bready (m_axi_host_bready),
        .m_axi_host_bid    (m_axi_host_bid),
        .m_axi_host_bresp  (m_axi_host_bresp),
        .m_axi_host_arvalid(m_axi_host_arvalid),
        .m_axi_host_arready(m_axi_host_arready),
        .m_axi_host_arid   (m_axi_host_arid),
        .m_axi_host_araddr (m_axi_host_araddr),
        .m_axi_host_arlen  (m_axi_host_arlen),
        .m_axi_host_arsize (m_axi_host_arsize),
        .m_axi_host_arburst(m_axi_host_arburst),
        .m_axi_host_rvalid (m_axi_host_rvalid),
        .m_axi_host_rready (m_axi_host_rready),
        .m_axi_host_rid    (m_axi_host_rid),
        .m_axi_host_rdata  (m_axi_host_rdata),
        .m_axi_host_rresp  (m_axi_host_rresp),
        .m_axi_host_rlast  (m_axi_host_rlast),
        .s_axil_csr_awvalid(s_axil_csr_awvalid),
        .s_axil_csr_awready(s_axil_csr_awready),
        .s_axil_csr_awaddr (s_axil_csr_awaddr),
        .s_axil_csr_wvalid (s_axil_csr_wvalid),
        .s_axil_csr_wready (s_axil_csr_wready),
        .s_axil_csr_wdata  (s_axil_csr_wdata),
        .s_axil_csr_wstrb  (s_axil_csr_wstrb),
        .s_axil_csr_bvalid (s_axil_csr_bvalid),
        .s_axil_csr_bready (s_axil_csr_bready),
        .s_axil_csr_bresp  (s_axil_csr_bresp),
        .s_axil_csr_arvalid(s_axil_csr_arvalid),
        .s_axil_csr_arready(s_axil_csr_arready),
        .s_axil_csr_araddr (s_axil_csr_araddr),
        .s_axil_csr_rvalid (s_axil_csr_rvalid),
        .s_axil_csr_rready (s_axil_csr_rready),
        .s_axil_csr_rdata  (s_axil_csr_rdata),
        .s_axil_csr_rresp  (s_axil_csr_rresp)
    );

    hd_tb_cover u_cover (
        .clk               (clk),
        .rst_n             (rst_n),
        .s_axis_rx_tvalid  (s_axis_rx_tvalid),
        .s_axis_rx_tready  (s_axis_rx_tready),
        .s_axis_rx_tdata   (s_axis_rx_tdata),
        .s_axis_rx_tlast   (s_axis_rx_tlast),
        .m_axis_tx_tvalid  (m_axis_tx_tvalid),
        .m_axi_hbm_arvalid (m_axi_hbm_arvalid),
        .m_axi_hbm_rvalid  (m_axi_hbm_rvalid),
        .m_axi_hbm_rready  (m_axi_hbm_rready),
        .m_axi_hbm_rresp   (m_axi_hbm_rresp),
        .m_axi_hbm_bvalid  (m_axi_hbm_bvalid),
        .m_axi_hbm_bready  (m_axi_hbm_bready),
        .m_axi_hbm_bresp   (m_axi_hbm_bresp),
        .s_axil_csr_awvalid(s_axil_csr_awvalid),
        .s_axil_csr_arvalid(s_axil_csr_arvalid),
        .s_axil_csr_arready(s_axil_csr_arready),
        .s_axil_csr_araddr (s_axil_csr_araddr),
        .s_axil_csr_rvalid (s_axil_csr_rvalid),
        .s_axil_csr_rready (s_axil_csr_rready),
        .s_axil_csr_rdata  (s_axil_csr_rdata)
    );
  end

  // ---------------------------------------------------------------------------
  // Stream models
  // ---------------------------------------------------------------------------

  hd_tb_axis_source u_source (
      .clk      (clk),
      .rst_n    (model_rst_n),
      .time_ns  (time_ns),
      .gap_pct  (rx_gap_pct),
      .line_rate(rx_line_rate),
      .tvalid   (s_axis_rx_tvalid),
      .tready   (s_axis_rx_tready),
      .tdata    (s_axis_rx_tdata),
      .tkeep    (s_axis_rx_tkeep),
      .tlast    (s_axis_rx_tlast),
      .tuser    (s_axis_rx_tuser)
  );

  hd_tb_axis_sink u_sink (
      .clk      (clk),
      .rst_n    (model_rst_n),
      .ready_pct(tx_ready_pct),
      .tvalid   (m_axis_tx_tvalid),
      .tready   (m_axis_tx_tready),
      .tdata    (m_axis_tx_tdata),
      .tkeep    (m_axis_tx_tkeep),
      .tlast    (m_axis_tx_tlast),
      .tuser    (m_axis_tx_tuser)
  );

  // ---------------------------------------------------------------------------
  // Memory and register models
  // ---------------------------------------------------------------------------

  hd_tb_axi_mem #(
      .ADDR_W(40),
      .DATA_W(512),
      .ID_W  (8)
  ) u_hbm (
      .clk      (clk),
      .rst_n    (model_rst_n),
      .min_ns   (hbm_min_ns),
      .max_ns   (hbm_max_ns),
      .ready_pct(hbm_ready_pct),
      .awvalid  (m_axi_hbm_awvalid),
      .awready  (m_axi_hbm_awready),
      .awid     (m_axi_hbm_awid),
      .awaddr   (m_axi_hbm_awaddr),
      .awlen    (m_axi_hbm_awlen),
      .awsize   (m_axi_hbm_awsize),
      .awburst  (m_axi_hbm_awburst),
      .wvalid   (m_axi_hbm_wvalid),
      .wready   (m_axi_hbm_wready),
      .wdata    (m_axi_hbm_wdata),
      .wstrb    (m_axi_hbm_wstrb),
      .wlast    (m_axi_hbm_wlast),
      .bvalid   (m_axi_hbm_bvalid),
      .bready   (m_axi_hbm_bready),
      .bid      (m_axi_hbm_bid),
      .bresp    (m_axi_hbm_bresp),
      .arvalid  (m_axi_hbm_arvalid),
      .arready  (m_axi_hbm_arready),
      .arid     (m_axi_hbm_arid),
      .araddr   (m_axi_hbm_araddr),
      .arlen    (m_axi_hbm_arlen),
      .arsize   (m_axi_hbm_arsize),
      .arburst  (m_axi_hbm_arburst),
      .rvalid   (m_axi_hbm_rvalid),
      .rready   (m_axi_hbm_rready),
      .rid      (m_axi_hbm_rid),
      .rdata    (m_axi_hbm_rdata),
      .rresp    (m_axi_hbm_rresp),
      .rlast    (m_axi_hbm_rlast)
  );

  hd_tb_axi_mem #(
      .ADDR_W(64),
      .DATA_W(128),
      .ID_W  (4)
  ) u_host (
      .clk      (clk),
      .rst_n    (model_rst_n),
      .min_ns   (host_min_ns),
      .max_ns   (host_max_ns),
      .ready_pct(host_ready_pct),
      .awvalid  (m_axi_host_awvalid),
      .awready  (m_axi_host_awready),
      .awid     (m_axi_host_awid),
      .awaddr   (m_axi_host_awaddr),
      .awlen    (m_axi_host_awlen),
      .awsize   (m_axi_host_awsize),
      .awburst  (m_axi_host_awburst),
      .wvalid   (m_axi_host_wvalid),
      .wready   (m_axi_host_wready),
      .wdata    (m_axi_host_wdata),
      .wstrb    (m_axi_host_wstrb),
      .wlast    (m_axi_host_wlast),
      .bvalid   (m_axi_host_bvalid),
      .bready   (m_axi_host_bready),
      .bid      (m_axi_host_bid),
      .bresp    (m_axi_host_bresp),
      .arvalid  (m_axi_host_arvalid),
      .arready  (m_axi_host_arready),
      .arid     (m_axi_host_arid),
      .araddr   (m_axi_host_araddr),
      .arlen    (m_axi_host_arlen),
      .arsize   (m_axi_host_arsize),
      .arburst  (m_axi_host_arburst),
      .rvalid   (m_axi_host_rvalid),
      .rready   (m_axi_host_rready),
      .rid      (m_axi_host_rid),
      .rdata    (m_axi_host_rdata),
      .rresp    (m_axi_host_rresp),
      .rlast    (m_axi_host_rlast)
  );

  hd_tb_axil_master u_csr (
      .clk      (clk),
      .rst_n    (model_rst_n),
      .delay_max(csr_delay_max),
      .ready_pct(csr_ready_pct),
      .awvalid  (s_axil_csr_awvalid),
      .awready  (s_axil_csr_awready),
      .awaddr   (s_axil_csr_awaddr),
      .wvalid   (s_axil_csr_wvalid),
      .wready   (s_axil_csr_wready),
      .wdata    (s_axil_csr_wdata),
      .wstrb    (s_axil_csr_wstrb),
      .bvalid   (s_axil_csr_bvalid),
      .bready   (s_axil_csr_bready),
      .bresp    (s_axil_csr_bresp),
      .arvalid  (s_axil_csr_arvalid),
      .arready  (s_axil_csr_arready),
      .araddr   (s_axil_csr_araddr),
      .rvalid   (s_axil_csr_rvalid),
      .rready   (s_axil_csr_rready),
      .rdata    (s_axil_csr_rdata),
      .rresp    (s_axil_csr_rresp)
  );

  // ---------------------------------------------------------------------------
  // Protocol checkers
  // ---------------------------------------------------------------------------

  hd_tb_axis_chk #(
      .DATA_W      (512),
      .USER_W      (64),
      .DUT_IS_SLAVE(1'b1),
      .FRAME_USER  (1'b0)
  ) u_rx_chk (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_axis_rx_tvalid),
      .tready(s_axis_rx_tready),
      .tdata (s_axis_rx_tdata),
      .tkeep (s_axis_rx_tkeep),
      .tlast (s_axis_rx_tlast),
      .tuser (s_axis_rx_tuser)
  );

  hd_tb_axis_chk #(
      .DATA_W      (512),
      .USER_W      (65),
      .DUT_IS_SLAVE(1'b0),
      .FRAME_USER  (1'b1)
  ) u_tx_chk (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_tx_tvalid),
      .tready(m_axis_tx_tready),
      .tdata (m_axis_tx_tdata),
      .tkeep (m_axis_tx_tkeep),
      .tlast (m_axis_tx_tlast),
      .tuser (m_axis_tx_tuser)
  );

  hd_tb_axi_chk #(
      .ADDR_W         (40),
      .DATA_W         (512),
      .ID_W           (8),
      .MAX_READ_BEATS (4),
      .MAX_WRITE_BEATS(1)
  ) u_hbm_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_axi_hbm_awvalid),
      .awready(m_axi_hbm_awready),
      .awid   (m_axi_hbm_awid),
      .awaddr (m_axi_hbm_awaddr),
      .awlen  (m_axi_hbm_awlen),
      .awsize (m_axi_hbm_awsize),
      .awburst(m_axi_hbm_awburst),
      .wvalid (m_axi_hbm_wvalid),
      .wready (m_axi_hbm_wready),
      .wdata  (m_axi_hbm_wdata),
      .wstrb  (m_axi_hbm_wstrb),
      .wlast  (m_axi_hbm_wlast),
      .bvalid (m_axi_hbm_bvalid),
      .bready (m_axi_hbm_bready),
      .bid    (m_axi_hbm_bid),
      .bresp  (m_axi_hbm_bresp),
      .arvalid(m_axi_hbm_arvalid),
      .arready(m_axi_hbm_arready),
      .arid   (m_axi_hbm_arid),
      .araddr (m_axi_hbm_araddr),
      .arlen  (m_axi_hbm_arlen),
      .arsize (m_axi_hbm_arsize),
      .arburst(m_axi_hbm_arburst),
      .rvalid (m_axi_hbm_rvalid),
      .rready (m_axi_hbm_rready),
      .rid    (m_axi_hbm_rid),
      .rdata  (m_axi_hbm_rdata),
      .rresp  (m_axi_hbm_rresp),
      .rlast  (m_axi_hbm_rlast)
  );

  // Host reads (the loader) may use any AXI4 length within a 4 KB page
  hd_tb_axi_chk #(
      .ADDR_W         (64),
      .DATA_W         (128),
      .ID_W           (4),
      .MAX_READ_BEATS (256),
      .MAX_WRITE_BEATS(16)
  ) u_host_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_axi_host_awvalid),
      .awready(m_axi_host_awready),
      .awid   (m_axi_host_awid),
      .awaddr (m_axi_host_awaddr),
      .awlen  (m_axi_host_awlen),
      .awsize (m_axi_host_awsize),
      .awburst(m_axi_host_awburst),
      .wvalid (m_axi_host_wvalid),
      .wready (m_axi_host_wready),
      .wdata  (m_axi_host_wdata),
      .wstrb  (m_axi_host_wstrb),
      .wlast  (m_axi_host_wlast),
      .bvalid (m_axi_host_bvalid),
      .bready (m_axi_host_bready),
      .bid    (m_axi_host_bid),
      .bresp  (m_axi_host_bresp),
      .arvalid(m_axi_host_arvalid),
      .arready(m_axi_host_arready),
      .arid   (m_axi_host_arid),
      .araddr (m_axi_host_araddr),
      .arlen  (m_axi_host_arlen),
      .arsize (m_axi_host_arsize),
      .arburst(m_axi_host_arburst),
      .rvalid (m_axi_host_rvalid),
      .rready (m_axi_host_rready),
      .rid    (m_axi_host_rid),
      .rdata  (m_axi_host_rdata),
      .rresp  (m_axi_host_rresp),
      .rlast  (m_axi_host_rlast)
  );

  hd_tb_axil_chk u_csr_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(s_axil_csr_awvalid),
      .awready(s_axil_csr_awready),
      .awaddr (s_axil_csr_awaddr),
      .wvalid (s_axil_csr_wvalid),
      .wready (s_axil_csr_wready),
      .wdata  (s_axil_csr_wdata),
      .wstrb  (s_axil_csr_wstrb),
      .bvalid (s_axil_csr_bvalid),
      .bready (s_axil_csr_bready),
      .bresp  (s_axil_csr_bresp),
      .arvalid(s_axil_csr_arvalid),
      .arready(s_axil_csr_arready),
      .araddr (s_axil_csr_araddr),
      .rvalid (s_axil_csr_rvalid),
      .rready (s_axil_csr_rready),
      .rdata  (s_axil_csr_rdata),
      .rresp  (s_axil_csr_rresp)
  );

  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
  else $error("irq unknown out of reset");

  // ---------------------------------------------------------------------------
  // Counters and watchdog
  // ---------------------------------------------------------------------------

  // Counters are updated in place so that tests may also write them
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    cycles++;
    watchdog++;
    if (watchdog > cycle_limit) begin
      $display("RESULT: FAIL %s watchdog", test);
      $finish;
    end

    if (!rst_n) begin
      hbm_outstanding_reads = 0;
      irq_last <= 1'b0;
    end else begin
      if (s_axis_rx_tvalid && !s_axis_rx_tready) begin
        rx_stall_cycles++;
      end
      if (s_axis_rx_tvalid && s_axis_rx_tready) begin
        rx_beats++;
      end
      if (m_axis_tx_tvalid && m_axis_tx_tready) begin
        tx_beats++;
      end
      if (m_axi_hbm_arvalid && m_axi_hbm_arready) begin
        hbm_outstanding_reads++;
      end
      if (m_axi_hbm_rvalid && m_axi_hbm_rready && m_axi_hbm_rlast) begin
        hbm_outstanding_reads--;
      end
      if (hbm_outstanding_reads > hbm_peak_outstanding_reads) begin
        hbm_peak_outstanding_reads = hbm_outstanding_reads;
      end
      if (irq && !irq_last) begin
        irq_count++;
      end
      irq_last <= irq;
    end
  end
  /* verilator lint_on BLKSEQ */

  // Accepted ingress frames and complete egress frames leave their models at
  // the falling edge. An egress frame takes the id of the ingress frame with
  // its timestamp, which is unique because time advances every cycle.
  /* verilator lint_off BLKSEQ */
  always @(negedge clk) begin
    hd_frame frame;
    while (u_source.accepted.size() > 0) begin
      frame = u_source.accepted.pop_front();
      id_by_ts[frame.ts] = frame.id;
      rx_frames.push_back(frame);
    end
    while (u_sink.frames.size() > 0) begin
      frame = u_sink.frames.pop_front();
      frame.id = id_by_ts.exists(frame.ts) ? id_by_ts[frame.ts] : -1;
      tx_frames.push_back(frame);
    end
  end
  /* verilator lint_on BLKSEQ */

  // ---------------------------------------------------------------------------
  // Test name
  // ---------------------------------------------------------------------------

  // The last scope named tb_<test> above the harness gives the name
  function automatic string derive_test_name(string path);
    string name = "";
    int start = 0;
    for (int i = 0; i <= path.len(); i++) begin
      if (i == path.len() || path[i] == ".") begin
        string part = path.substr(start, i - 1);
        if (part.len() > 3 && part.substr(0, 2) == "tb_") begin
          name = part.substr(3, part.len() - 1);
        end
        start = i + 1;
      end
    end
    return (name != "") ? name : path;
  endfunction

  initial begin
    test = (TEST_NAME != "") ? TEST_NAME : derive_test_name($sformatf("%m"));
  end

  // ---------------------------------------------------------------------------
  // Test interface
  // ---------------------------------------------------------------------------

  // Returns in the last cycle of reset, so that requests made at once are
  // offered in the block's first cycle out of reset. Frames queued on ingress
  // and every transaction in flight are dropped; memory contents stay.
  /* verilator lint_off VARHIDDEN */
  // The argument keeps its name from the harness interface
  task automatic reset_dut(int cycles = 8);
    @(negedge clk);
    reset_left = (cycles < 2) ? 2 : cycles;
    do @(negedge clk); while (!(model_rst_n && !rst_n));
  endtask
  /* verilator lint_on VARHIDDEN */

  // Suite restart
  // The block and the models are held in reset while every memory, queue,
  // knob and counter returns to its start. The cycle count runs on, so that
  // a watcher left by an earlier test never meets a cycle it waits for. The
  // test's own reset_dut() then releases the reset.
  task automatic restart(string name, longint limit, int buckets);
    @(negedge clk);
    reset_left = -1;
    repeat (4) @(negedge clk);

    u_hbm.clear();
    u_host.clear();
    u_sink.frames.delete();
    rx_frames.delete();
    tx_frames.delete();
    id_by_ts.delete();

    tx_ready_pct               = 100;
    rx_gap_pct                 = 0;
    rx_line_rate               = 1'b0;
    hbm_min_ns                 = 150;
    hbm_max_ns                 = 400;
    hbm_ready_pct              = 100;
    host_min_ns                = 50;
    host_max_ns                = 200;
    host_ready_pct             = 100;
    csr_delay_max              = 3;
    csr_ready_pct              = 70;

    rx_stall_cycles            = 0;
    rx_beats                   = 0;
    tx_beats                   = 0;
    irq_count                  = 0;
    hbm_peak_outstanding_reads = 0;

    test                       = name;
    cycle_limit                = limit;
    table_bucket_bits          = buckets;
    watchdog                   = 0;
    $display("SUITE: start %s at cycle %0d", name, cycles);
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // The register checker requires OKAY, so only an access ended by a reset is
  // reported here
  task automatic csr_write(bit [11:0] addr, bit [31:0] data);
    csr_write_strobes(addr, data, 4'hF);
  endtask

  task automatic csr_write_strobes(bit [11:0] addr, bit [31:0] data, bit [3:0] strobes);
    logic [1:0] resp;
    u_csr.write(addr, data, strobes, resp);
    if (resp == u_csr.ABORTED) begin
      $display("%s: register write to %h ended by reset", test, addr);
    end
  endtask

  task automatic csr_read(bit [11:0] addr, output bit [31:0] data);
    logic [31:0] value;
    logic [ 1:0] resp;
    u_csr.read(addr, value, resp);
    if (resp == u_csr.ABORTED) begin
      $display("%s: register read of %h ended by reset", test, addr);
    end
    data = value;
  endtask

  task automatic send(hd_frame f);
    u_source.push(f);
  endtask

  // Returns once the last frame is in rx_frames. The falling-edge process
  // above moves it there, and a test woken at the same edge may run first.
  task automatic wait_rx_idle();
    while (!u_source.idle() || u_source.accepted.size() > 0) begin
      @(negedge clk);
    end
  endtask

  function automatic bit active();
    return s_axis_rx_tvalid || !u_source.idle() || m_axis_tx_tvalid ||
        m_axi_hbm_awvalid || m_axi_hbm_wvalid || m_axi_hbm_arvalid ||
        m_axi_hbm_bvalid || m_axi_hbm_rvalid || u_hbm.occupancy() > 0 ||
        m_axi_host_awvalid || m_axi_host_wvalid || m_axi_host_arvalid ||
        m_axi_host_bvalid || m_axi_host_rvalid || u_host.occupancy() > 0;
  endfunction

  task automatic wait_quiet(int idle_cycles);
    int quiet = 0;
    while (quiet < idle_cycles) begin
      @(negedge clk);
      quiet = active() ? 0 : quiet + 1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Memory back doors
  // ---------------------------------------------------------------------------

  task automatic hbm_write_line(bit [39:0] addr, bit [511:0] line);
    u_hbm.write_word(64'(addr), line);
  endtask

  task automatic hbm_read_line(bit [39:0] addr, output bit [511:0] line);
    line = u_hbm.read_word(64'(addr));
  endtask

  // Words that were never written read from source
  function automatic void hbm_set_backing(hd_tb_backing source);
    u_hbm.backing = source;
  endfunction

  task automatic hbm_inject_error(bit [39:0] addr, bit is_write, int count);
    u_hbm.inject_error(64'(addr), is_write ? 1 : 0, count);
  endtask

  task automatic host_write(bit [63:0] addr, bytes_t data);
    int index = 0;
    while (index < data.size()) begin
      bit [ 63:0] word_addr = addr + 64'(index);
      bit [127:0] word = '0;
      bit [ 15:0] strobes = '0;
      for (int lane = int'(word_addr[3:0]); lane < 16 && index < data.size(); lane++) begin
        word[8*lane+:8] = data[index];
        strobes[lane]   = 1'b1;
        index++;
      end
      u_host.write_word(word_addr, word, strobes);
    end
  endtask

  task automatic host_read(bit [63:0] addr, int len, output bytes_t data);
    bit [127:0] word;
    data.delete();
    for (int index = 0; index < len; index++) begin
      bit [63:0] byte_addr = addr + 64'(index);
      if (index == 0 || byte_addr[3:0] == 4'd0) begin
        word = u_host.read_word(byte_addr);
      end
      data.push_back(word[8*byte_addr[3:0]+:8]);
    end
  endtask

  // The next read or write burst that touches the 16-byte word at addr
  // answers SLVERR
  task automatic host_inject_error(bit [63:0] addr);
    u_host.inject_error(addr, 2, 1);
  endtask

endmodule
