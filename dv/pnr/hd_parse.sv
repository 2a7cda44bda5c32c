// =============================================================================
// hd_parse.sv: routed parser netlist behind the RTL ports
// =============================================================================

// The routed netlist of hd_parse has its interfaces as flat ports, so a
// netlist run of the parser tests puts this module in the RTL's place and
// renames the netlist's module hd_parse_routed.
module hd_parse
  import hd_pkg::*;
  import hd_parse_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  hd_cfg_t                             cfg,
    input  logic                                rx_tvalid,
    output logic                                rx_tready,
    input  logic              [     DATA_W-1:0] rx_tdata,
    input  logic              [     KEEP_W-1:0] rx_tkeep,
    input  logic                                rx_tlast,
    input  logic              [  RX_USER_W-1:0] rx_tuser,
           hd_frame_wr_if.src                   frame_wr,
           hd_desc_wr_if.src                    desc_wr,
           hd_lookup_if.src                     lookup,
           hd_release_if.src                    bypass,
    output logic                                stat_rx_frame,
    output logic              [      LEN_W-1:0] stat_rx_bytes,
    output logic                                stat_bypass_frame,
    output logic              [ERR_CLASSES-1:0] stat_err_class
);

  hd_parse_routed u_routed (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .rx_tvalid         (rx_tvalid),
      .rx_tready         (rx_tready),
      .rx_tdata          (rx_tdata),
      .rx_tkeep          (rx_tkeep),
      .rx_tlast          (rx_tlast),
      .rx_tuser          (rx_tuser),
      .stat_rx_frame     (stat_rx_frame),
      .stat_rx_bytes     (stat_rx_bytes),
      .stat_bypass_frame (stat_bypass_frame),
      .stat_err_class    (stat_err_class),
      .\frame_wr.valid   (frame_wr.valid),
      .\frame_wr.data    (frame_wr.data),
      .\frame_wr.first   (frame_wr.first),
      .\frame_wr.last    (frame_wr.last),
      .\frame_wr.bytes   (frame_wr.bytes),
      .\frame_wr.ready   (frame_wr.ready),
      .\frame_wr.handle  (frame_wr.handle),
      .\desc_wr.valid    (desc_wr.valid),
      .\desc_wr.handle   (desc_wr.handle),
      .\desc_wr.desc     (desc_wr.desc),
      .\lookup.valid     (lookup.valid),
      .\lookup.req       (lookup.req),
      .\lookup.ready     (lookup.ready),
      .\bypass.valid     (bypass.valid),
      .\bypass.rel       (bypass.rel),
      .\bypass.ready     (bypass.ready)
  );

endmodule
