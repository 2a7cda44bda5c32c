// =============================================================================
// hd_tb_loopback.sv: block stand-in for the environment self-test
// =============================================================================

`timescale 1ns / 1ps

// Has the block's ports. Ingress passes straight to egress with the first
// beat's TUSER held over the frame and the mirror flag taken from bit 0 of
// the frame's first byte. The memory ports are driven by AXI masters that the
// self-test calls, and the register port holds sixteen scratch words, of which
// bit 0 of word 5 drives irq.
module hd_tb_loopback (
    input  logic         clk,
    input  logic         rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Time is not used by a wire-through
    input  logic [ 63:0] time_ns,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         irq,
    input  logic         s_axis_rx_tvalid,
    output logic         s_axis_rx_tready,
    input  logic [511:0] s_axis_rx_tdata,
    input  logic [ 63:0] s_axis_rx_tkeep,
    input  logic         s_axis_rx_tlast,
    input  logic [ 63:0] s_axis_rx_tuser,
    output logic         m_axis_tx_tvalid,
    input  logic         m_axis_tx_tready,
    output logic [511:0] m_axis_tx_tdata,
    output logic [ 63:0] m_axis_tx_tkeep,
    output logic         m_axis_tx_tlast,
    output logic [ 64:0] m_axis_tx_tuser,
    output logic         m_axi_hbm_awvalid,
    input  logic         m_axi_hbm_awready,
    output logic [  7:0] m_axi_hbm_awid,
    output logic [ 39:0] m_axi_hbm_awaddr,
    output logic [  7:0] m_axi_hbm_awlen,
    output logic [  2:0] m_axi_hbm_awsize,
    output logic [  1:0] m_axi_hbm_awburst,
    output logic         m_axi_hbm_wvalid,
    input  logic         m_axi_hbm_wready,
    output logic [511:0] m_axi_hbm_wdata,
    output logic [ 63:0] m_axi_hbm_wstrb,
    output logic         m_axi_hbm_wlast,
    input  logic         m_axi_hbm_bvalid,
    output logic         m_axi_hbm_bready,
    input  logic [  7:0] m_axi_hbm_bid,
    input  logic [  1:0] m_axi_hbm_bresp,
    output logic         m_axi_hbm_arvalid,
    input  logic         m_axi_hbm_arready,
    output logic [  7:0] m_axi_hbm_arid,
    output logic [ 39:0] m_axi_hbm_araddr,
    output logic [  7:0] m_axi_hbm_arlen,
    output logic [  2:0] m_axi_hbm_arsize,
    output logic [  1:0] m_axi_hbm_arburst,
    input  logic         m_axi_hbm_rvalid,
    output logic         m_axi_hbm_rready,
    input  logic [  7:0] m_axi_hbm_rid,
    input  logic [511:0] m_axi_hbm_rdata,
    input  logic [  1:0] m_axi_hbm_rresp,
    input  logic         m_axi_hbm_rlast,
    output logic         m_axi_host_awvalid,
    input  logic         m_axi_host_awready,
    output logic [  3:0] m_axi_host_awid,
    output logic [ 63:0] m_axi_host_awaddr,
    output logic [  7:0] m_axi_host_awlen,
    output logic [  2:0] m_axi_host_awsize,
    output logic [  1:0] m_axi_host_awburst,
    output logic         m_axi_host_wvalid,
    input  logic         m_axi_host_wready,
    output logic [127:0] m_axi_host_wdata,
    output logic [ 15:0] m_axi_host_wstrb,
    output logic         m_axi_host_wlast,
    input  logic         m_axi_host_bvalid,
    output logic         m_axi_host_bready,
    input  logic [  3:0] m_axi_host_bid,
    input  logic [  1:0] m_axi_host_bresp,
    output logic         m_axi_host_arvalid,
    input  logic         m_axi_host_arready,
    output logic [  3:0] m_axi_host_arid,
    output logic [ 63:0] m_axi_host_araddr,
    output logic [  7:0] m_axi_host_arlen,
    output logic [  2:0] m_axi_host_arsize,
    output logic [  1:0] m_axi_host_arburst,
    input  logic         m_axi_host_rvalid,
    output logic         m_axi_host_rready,
    input  logic [  3:0] m_axi_host_rid,
    input  logic [127:0] m_axi_host_rdata,
    input  logic [  1:0] m_axi_host_rresp,
    input  logic         m_axi_host_rlast,
    input  logic         s_axil_csr_awvalid,
    output logic         s_axil_csr_awready,
    input  logic [ 11:0] s_axil_csr_awaddr,
    input  logic         s_axil_csr_wvalid,
    output logic         s_axil_csr_wready,
    input  logic [ 31:0] s_axil_csr_wdata,
    input  logic [  3:0] s_axil_csr_wstrb,
    output logic         s_axil_csr_bvalid,
    input  logic         s_axil_csr_bready,
    output logic [  1:0] s_axil_csr_bresp,
    input  logic         s_axil_csr_arvalid,
    output logic         s_axil_csr_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Accesses are aligned, so address bits [1:0] are not decoded
    input  logic [ 11:0] s_axil_csr_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         s_axil_csr_rvalid,
    input  logic         s_axil_csr_rready,
    output logic [ 31:0] s_axil_csr_rdata,
    output logic [  1:0] s_axil_csr_rresp
);

  localparam int SCRATCH_WORDS = 16;
  localparam int IRQ_WORD = 5;

  int          master_ready_pct = 100;
  int          master_gap_pct = 0;

  // ---------------------------------------------------------------------------
  // Stream wire-through
  // ---------------------------------------------------------------------------

  logic        in_frame;
  logic [64:0] frame_user;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
    end else if (s_axis_rx_tvalid && s_axis_rx_tready) begin
      in_frame <= !s_axis_rx_tlast;
      if (!in_frame) begin
        frame_user <= {s_axis_rx_tdata[0], s_axis_rx_tuser};
      end
    end
  end

  assign s_axis_rx_tready = rst_n && m_axis_tx_tready;
  assign m_axis_tx_tvalid = rst_n && s_axis_rx_tvalid;
  assign m_axis_tx_tdata  = s_axis_rx_tdata;
  assign m_axis_tx_tkeep  = s_axis_rx_tkeep;
  assign m_axis_tx_tlast  = s_axis_rx_tlast;
  assign m_axis_tx_tuser  = in_frame ? frame_user : {s_axis_rx_tdata[0], s_axis_rx_tuser};

  // ---------------------------------------------------------------------------
  // Memory masters
  // ---------------------------------------------------------------------------

  hd_tb_axi_master #(
      .ADDR_W(40),
      .DATA_W(512),
      .ID_W  (8)
  ) u_hbm_master (
      .clk      (clk),
      .rst_n    (rst_n),
      .ready_pct(master_ready_pct),
      .gap_pct  (master_gap_pct),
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

  hd_tb_axi_master #(
      .ADDR_W(64),
      .DATA_W(128),
      .ID_W  (4)
  ) u_host_master (
      .clk      (clk),
      .rst_n    (rst_n),
      .ready_pct(master_ready_pct),
      .gap_pct  (master_gap_pct),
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

  // ---------------------------------------------------------------------------
  // Scratch registers
  // ---------------------------------------------------------------------------

  // Address and data are taken independently, so either is accepted in the
  // first cycle after reset
  logic [31:0] scratch    [SCRATCH_WORDS];
  logic        aw_held;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [11:0] aw_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        w_held;
  logic [31:0] w_data;
  logic [ 3:0] w_strb;
  logic [ 3:0] word_index;
  logic        b_pending;
  logic        r_pending;
  logic [31:0] r_data;

  assign s_axil_csr_awready = rst_n && !aw_held;
  assign s_axil_csr_wready  = rst_n && !w_held;
  assign s_axil_csr_arready = rst_n && !r_pending;
  assign s_axil_csr_bvalid  = rst_n && b_pending;
  assign s_axil_csr_rvalid  = rst_n && r_pending;
  assign s_axil_csr_rdata   = r_data;
  assign s_axil_csr_bresp   = 2'b00;
  assign s_axil_csr_rresp   = 2'b00;
  assign irq                = scratch[IRQ_WORD][0];
  assign word_index         = aw_addr[5:2];

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_held   <= 1'b0;
      w_held    <= 1'b0;
      b_pending <= 1'b0;
      r_pending <= 1'b0;
      for (int i = 0; i < SCRATCH_WORDS; i++) begin
        scratch[i] <= '0;
      end
    end else begin
      if (s_axil_csr_awvalid && s_axil_csr_awready) begin
        aw_held <= 1'b1;
        aw_addr <= s_axil_csr_awaddr;
      end
      if (s_axil_csr_wvalid && s_axil_csr_wready) begin
        w_held <= 1'b1;
        w_data <= s_axil_csr_wdata;
        w_strb <= s_axil_csr_wstrb;
      end
      if (aw_held && w_held && !b_pending) begin
        if (aw_addr[11:6] == '0) begin
          for (int b = 0; b < 4; b++) begin
            if (w_strb[b]) begin
              scratch[word_index][8*b+:8] <= w_data[8*b+:8];
            end
          end
        end
        b_pending <= 1'b1;
      end
      if (s_axil_csr_bvalid && s_axil_csr_bready) begin
        b_pending <= 1'b0;
        aw_held   <= 1'b0;
        w_held    <= 1'b0;
      end
      if (s_axil_csr_arvalid && s_axil_csr_arready) begin
        r_pending <= 1'b1;
        r_data <= (s_axil_csr_araddr[11:6] == '0) ? scratch[s_axil_csr_araddr[5:2]] : 32'h0;
      end
      if (s_axil_csr_rvalid && s_axil_csr_rready) begin
        r_pending <= 1'b0;
      end
    end
  end

endmodule
