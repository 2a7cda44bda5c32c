// =============================================================================
// hd_top_xcheck.sv: every control output of the block known out of reset
// =============================================================================

`timescale 1ns / 1ps

// Bound into hd_top for a run of the block's synthesized netlist, which
// starts from x in every register. At each rising clock edge at which rst_n
// was high in the cycle before, every valid, ready and interrupt output of
// the block must be 0 or 1. That holds from the first cycle after a reset
// ends. The harness's own checkers look at the same ports but may be
// disabled; this count is printed at the end, and each unknown output raises
// an error.
module hd_top_xcheck (
    input logic clk,
    input logic rst_n,
    input logic irq,
    input logic s_axis_rx_tready,
    input logic m_axis_tx_tvalid,
    input logic m_axi_hbm_awvalid,
    input logic m_axi_hbm_wvalid,
    input logic m_axi_hbm_bready,
    input logic m_axi_hbm_arvalid,
    input logic m_axi_hbm_rready,
    input logic m_axi_host_awvalid,
    input logic m_axi_host_wvalid,
    input logic m_axi_host_bready,
    input logic m_axi_host_arvalid,
    input logic m_axi_host_rready,
    input logic s_axil_csr_awready,
    input logic s_axil_csr_wready,
    input logic s_axil_csr_bvalid,
    input logic s_axil_csr_arready,
    input logic s_axil_csr_rvalid
);
  localparam int OUTPUTS = 18;
  localparam string NAMES[OUTPUTS] = '{
      "irq",
      "s_axis_rx_tready",
      "m_axis_tx_tvalid",
      "m_axi_hbm_awvalid",
      "m_axi_hbm_wvalid",
      "m_axi_hbm_bready",
      "m_axi_hbm_arvalid",
      "m_axi_hbm_rready",
      "m_axi_host_awvalid",
      "m_axi_host_wvalid",
      "m_axi_host_bready",
      "m_axi_host_arvalid",
      "m_axi_host_rready",
      "s_axil_csr_awready",
      "s_axil_csr_wready",
      "s_axil_csr_bvalid",
      "s_axil_csr_arready",
      "s_axil_csr_rvalid"
  };

  logic [OUTPUTS-1:0] outputs;
  assign outputs = {
    irq,
    s_axis_rx_tready,
    m_axis_tx_tvalid,
    m_axi_hbm_awvalid,
    m_axi_hbm_wvalid,
    m_axi_hbm_bready,
    m_axi_hbm_arvalid,
    m_axi_hbm_rready,
    m_axi_host_awvalid,
    m_axi_host_wvalid,
    m_axi_host_bready,
    m_axi_host_arvalid,
    m_axi_host_rready,
    s_axil_csr_awready,
    s_axil_csr_wready,
    s_axil_csr_bvalid,
    s_axil_csr_arready,
    s_axil_csr_rvalid
  };

  longint cycles = 0;
  longint unknown_cycles = 0;
  longint resets = 0;
  bit     in_reset = 1'b1;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      cycles++;
      if (in_reset) begin
        resets++;
        in_reset = 1'b0;
      end
      if ($isunknown(outputs)) begin
        unknown_cycles++;
        if (unknown_cycles <= 20) begin
          for (int i = 0; i < OUTPUTS; i++) begin
            if ($isunknown(outputs[OUTPUTS-1-i])) begin
              $error("XCHECK: %s is %b in cycle %0d after reset %0d", NAMES[i], outputs[OUTPUTS-1-i],
                     cycles, resets);
            end
          end
        end
      end
    end else begin
      in_reset = 1'b1;
    end
  end

  final
    $display(
        "XCHECK: %0d cycles out of %0d resets checked, %0d with an unknown control output",
        cycles,
        resets,
        unknown_cycles
    );
endmodule

bind hd_top hd_top_xcheck u_xcheck (
    .clk               (clk),
    .rst_n             (rst_n),
    .irq               (irq),
    .s_axis_rx_tready  (s_axis_rx_tready),
    .m_axis_tx_tvalid  (m_axis_tx_tvalid),
    .m_axi_hbm_awvalid (m_axi_hbm_awvalid),
    .m_axi_hbm_wvalid  (m_axi_hbm_wvalid),
    .m_axi_hbm_bready  (m_axi_hbm_bready),
    .m_axi_hbm_arvalid (m_axi_hbm_arvalid),
    .m_axi_hbm_rready  (m_axi_hbm_rready),
    .m_axi_host_awvalid(m_axi_host_awvalid),
    .m_axi_host_wvalid (m_axi_host_wvalid),
    .m_axi_host_bready (m_axi_host_bready),
    .m_axi_host_arvalid(m_axi_host_arvalid),
    .m_axi_host_rready (m_axi_host_rready),
    .s_axil_csr_awready(s_axil_csr_awready),
    .s_axil_csr_wready (s_axil_csr_wready),
    .s_axil_csr_bvalid (s_axil_csr_bvalid),
    .s_axil_csr_arready(s_axil_csr_arready),
    .s_axil_csr_rvalid (s_axil_csr_rvalid)
);
