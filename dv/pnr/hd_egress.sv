// =============================================================================
// hd_egress.sv: routed egress netlist behind the RTL ports
// =============================================================================

// The egress unit is laid out at its default queue depths. Its netlist,
// renamed hd_egress_routed for these runs, takes the RTL's place through
// this shell, which stops a build at any other depth.
module hd_egress
  import hd_pkg::*;
#(
    parameter int FRAME_DEPTH = 8,
    parameter int BEAT_DEPTH  = 8,
    parameter int DONE_DEPTH  = 8,
    parameter int DROP_DEPTH  = 4
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
           hd_release_if.dst                     rel_bind,
           hd_release_if.dst                     rel_bypass,
           hd_release_if.dst                     rel_drop,
           hd_desc_rd_if.client                  desc_rd,
           hd_frame_rd_if.client                 frame_rd,
           hd_page_free_if.src                   page_free,
    output logic                                 tx_tvalid,
    input  logic                                 tx_tready,
    output logic                 [   DATA_W-1:0] tx_tdata,
    output logic                 [   KEEP_W-1:0] tx_tkeep,
    output logic                                 tx_tlast,
    output logic                 [TX_USER_W-1:0] tx_tuser,
    output logic                                 stat_tx_frame,
    output logic                 [    LEN_W-1:0] stat_tx_bytes,
    output logic                                 stat_drop_frame,
    output logic                                 stat_mirror_frame
);

  if (FRAME_DEPTH != 8 || BEAT_DEPTH != 8 || DONE_DEPTH != 8 || DROP_DEPTH != 4) begin : g_depth
    $fatal(1, "hd_egress was routed at its default queue depths");
  end

  hd_egress_routed u_routed (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .tx_tvalid               (tx_tvalid),
      .tx_tready               (tx_tready),
      .tx_tdata                (tx_tdata),
      .tx_tkeep                (tx_tkeep),
      .tx_tlast                (tx_tlast),
      .tx_tuser                (tx_tuser),
      .stat_tx_frame           (stat_tx_frame),
      .stat_tx_bytes           (stat_tx_bytes),
      .stat_drop_frame         (stat_drop_frame),
      .stat_mirror_frame       (stat_mirror_frame),
      .\rel_bind.valid         (rel_bind.valid),
      .\rel_bind.rel           (rel_bind.rel),
      .\rel_bind.ready         (rel_bind.ready),
      .\rel_bypass.valid       (rel_bypass.valid),
      .\rel_bypass.rel         (rel_bypass.rel),
      .\rel_bypass.ready       (rel_bypass.ready),
      .\rel_drop.valid         (rel_drop.valid),
      .\rel_drop.rel           (rel_drop.rel),
      .\rel_drop.ready         (rel_drop.ready),
      .\desc_rd.req_valid      (desc_rd.req_valid),
      .\desc_rd.req_handle     (desc_rd.req_handle),
      .\desc_rd.req_ready      (desc_rd.req_ready),
      .\desc_rd.rsp_valid      (desc_rd.rsp_valid),
      .\desc_rd.rsp_handle     (desc_rd.rsp_handle),
      .\desc_rd.rsp_desc       (desc_rd.rsp_desc),
      .\frame_rd.req_valid     (frame_rd.req_valid),
      .\frame_rd.req_page      (frame_rd.req_page),
      .\frame_rd.req_beat      (frame_rd.req_beat),
      .\frame_rd.req_ready     (frame_rd.req_ready),
      .\frame_rd.rsp_valid     (frame_rd.rsp_valid),
      .\frame_rd.rsp_data      (frame_rd.rsp_data),
      .\frame_rd.rsp_next_page (frame_rd.rsp_next_page),
      .\page_free.valid        (page_free.valid),
      .\page_free.handle       (page_free.handle),
      .\page_free.ready        (page_free.ready)
  );

endmodule
