// =============================================================================
// hd_tb_cover.sv: cover points seen at the block's ports
// =============================================================================

`timescale 1ns / 1ps

// Each cover property names its point in its label, and the coverage report
// reads the labels from this file, so a label and its cover property stay on
// one line.
module hd_tb_cover (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axis_rx_tvalid,
    input logic         s_axis_rx_tready,
    input logic [511:0] s_axis_rx_tdata,
    input logic         s_axis_rx_tlast,
    input logic         m_axis_tx_tvalid,
    input logic         m_axi_hbm_arvalid,
    input logic         m_axi_hbm_rvalid,
    input logic         m_axi_hbm_rready,
    input logic [  1:0] m_axi_hbm_rresp,
    input logic         m_axi_hbm_bvalid,
    input logic         m_axi_hbm_bready,
    input logic [  1:0] m_axi_hbm_bresp,
    input logic         s_axil_csr_awvalid,
    input logic         s_axil_csr_arvalid,
    input logic         s_axil_csr_arready,
    input logic [ 11:0] s_axil_csr_araddr,
    input logic         s_axil_csr_rvalid,
    input logic         s_axil_csr_rready,
    input logic [ 31:0] s_axil_csr_rdata
);
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_IPV6 = 16'h86DD;
  localparam logic [15:0] ETHERTYPE_TAG = 16'h8100;
  localparam logic [15:0] ETHERTYPE_OUTER_TAG = 16'h88A8;
  localparam logic [7:0] PROTOCOL_TCP = 8'd6;
  localparam int TCP_FLAG_SYN = 1;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  localparam logic [11:0] CSR_STATUS = 12'h00C;
  localparam logic [11:0] CSR_ERR_STATUS = 12'h010;
  localparam int STATUS_LOAD_REFUSED = 4;
  localparam int ERR_TABLE_FULL = 3;
  localparam int ERR_LOADER = 4;

  // ---------------------------------------------------------------------------
  // Ingress headers
  // ---------------------------------------------------------------------------

  // Only the first beat of a frame is decoded. Headers that reach past it
  // count for no TCP point.
  logic rx_first;
  logic rx_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_first <= 1'b1;
    end else if (s_axis_rx_tvalid && s_axis_rx_tready) begin
      rx_first <= s_axis_rx_tlast;
    end
  end

  assign rx_start = rx_first && s_axis_rx_tvalid && s_axis_rx_tready;

  function automatic logic [7:0] rx_byte(int index);
    return s_axis_rx_tdata[8*index+:8];
  endfunction

  function automatic logic [15:0] rx_half(int index);
    return {rx_byte(index), rx_byte(index + 1)};
  endfunction

  function automatic bit is_tag(logic [15:0] ethertype);
    return ethertype == ETHERTYPE_TAG || ethertype == ETHERTYPE_OUTER_TAG;
  endfunction

  int          tags;
  logic [15:0] ethertype;
  int          ip_offset;
  int          ip_header_bytes;
  int          tcp_offset;
  int          tcp_header_bytes;
  int          ip_total_bytes;
  bit          tcp_seen;
  logic [ 7:0] tcp_flags;

  always_comb begin
    tags = 0;
    if (is_tag(rx_half(12))) begin
      tags = is_tag(rx_half(16)) ? 2 : 1;
    end
    ethertype        = rx_half(12 + 4 * tags);
    ip_offset        = 14 + 4 * tags;
    ip_header_bytes  = 4 * int'(rx_byte(ip_offset)[3:0]);
    ip_total_bytes   = int'(rx_half(ip_offset + 2));
    tcp_offset       = ip_offset + ip_header_bytes;
    tcp_seen         = 1'b0;
    tcp_flags        = '0;
    tcp_header_bytes = 0;
    if (ethertype == ETHERTYPE_IPV4 && rx_byte(ip_offset)[7:4] == 4'd4
        && rx_byte(ip_offset + 9) == PROTOCOL_TCP && tcp_offset + 14 <= 64) begin
      tcp_seen         = 1'b1;
      tcp_flags        = rx_byte(tcp_offset + 13);
      tcp_header_bytes = 4 * int'(rx_byte(tcp_offset + 12)[7:4]);
    end
  end

  // ---------------------------------------------------------------------------
  // Control reads
  // ---------------------------------------------------------------------------

  // The harness has one read in flight at a time
  logic [11:0] read_addr;
  logic [ 7:0] load_number;
  bit          load_number_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_number_seen <= 1'b0;
    end else if (s_axil_csr_rvalid && s_axil_csr_rready && read_addr == CSR_STATUS) begin
      load_number      <= s_axil_csr_rdata[15:8];
      load_number_seen <= 1'b1;
    end
    if (s_axil_csr_arvalid && s_axil_csr_arready) begin
      read_addr <= s_axil_csr_araddr;
    end
  end

  logic status_read;
  logic err_status_read;

  assign status_read     = s_axil_csr_rvalid && s_axil_csr_rready && read_addr == CSR_STATUS;
  assign err_status_read = s_axil_csr_rvalid && s_axil_csr_rready && read_addr == CSR_ERR_STATUS;

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------

  // Key
  key_ipv4: cover property (@(posedge clk) disable iff (!rst_n)
      rx_start
      && ethertype == ETHERTYPE_IPV4);
  key_ipv6: cover property (@(posedge clk) disable iff (!rst_n)
      rx_start
      && ethertype == ETHERTYPE_IPV6);
  key_no_tag: cover property (@(posedge clk) disable iff (!rst_n) rx_start && tags == 0);
  key_one_tag: cover property (@(posedge clk) disable iff (!rst_n) rx_start && tags == 1);
  key_two_tags: cover property (@(posedge clk) disable iff (!rst_n) rx_start && tags == 2);

  // TCP rules
  tcp_syn_with_data: cover property (@(posedge clk) disable iff (!rst_n)
      rx_start
      && tcp_seen
      && tcp_flags[TCP_FLAG_SYN]
      && ip_total_bytes > ip_header_bytes + tcp_header_bytes);

  // Table
  table_full: cover property (@(posedge clk) disable iff (!rst_n)
      err_status_read
      && s_axil_csr_rdata[ERR_TABLE_FULL]);

  // Memory
  memory_read_error: cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_hbm_rvalid
      && m_axi_hbm_rready
      && m_axi_hbm_rresp != RESP_OKAY);
  memory_write_error: cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_hbm_bvalid
      && m_axi_hbm_bready
      && m_axi_hbm_bresp != RESP_OKAY);

  // Loader
  loader_refused: cover property (@(posedge clk) disable iff (!rst_n)
      status_read
      && s_axil_csr_rdata[STATUS_LOAD_REFUSED]);
  loader_error: cover property (@(posedge clk) disable iff (!rst_n)
      err_status_read
      && s_axil_csr_rdata[ERR_LOADER]);
  loader_number_wrap: cover property (@(posedge clk) disable iff (!rst_n)
      status_read
      && load_number_seen
      && load_number == 8'hFF
      && s_axil_csr_rdata[15:8] == 8'h00);

  // Reset
  reset_frames_in_flight: cover property (@(posedge clk)
      $fell(rst_n)
      && ($past(s_axis_rx_tvalid) || $past(m_axis_tx_tvalid) || $past(m_axi_hbm_arvalid)));
  reset_first_cycle_access: cover property (@(posedge clk)
      $rose(rst_n)
      && (s_axil_csr_awvalid || s_axil_csr_arvalid));
endmodule
