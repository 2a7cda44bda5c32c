// =============================================================================
// hd_host_evt.sv: routed event netlist behind the RTL ports
// =============================================================================

// The event module is laid out at the block's 24 sources. Its netlist,
// renamed hd_host_evt_routed for these runs, takes the RTL's place through
// this shell, which leaves the sources above the tests' own idle. An idle
// source never requests, so the round-robin order of the others and of the
// error records is that of the RTL at the tests' size.
module hd_host_evt
  import hd_pkg::*;
#(
    parameter int EVENT_SOURCES = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic [TIME_W-1:0] time_ns,
    input logic [      15:0] alert_rate,

    // Sources
    input  logic      [EVENT_SOURCES-1:0] source_valid,
    output logic      [EVENT_SOURCES-1:0] source_ready,
    input  hd_event_t [EVENT_SOURCES-1:0] source_rec,

    // Memory and host errors
    input logic err_hbm_read,
    input logic err_hbm_write,
    input logic err_poisoned,
    input logic err_host,

    // Records for the event ring
    output logic      out_valid,
    input  logic      out_ready,
    output hd_event_t out_rec,
    output logic      out_more,

    output logic stat_alert,
    output logic stat_alert_dropped,
    output logic stat_eviction
);

  localparam int ROUTED_SOURCES = 24;

  if (EVENT_SOURCES > ROUTED_SOURCES) begin : g_size
    $fatal(
        1, "hd_host_evt was routed with %0d sources, fewer than %0d", ROUTED_SOURCES, EVENT_SOURCES
    );
  end

  // Idle sources
  logic      [ROUTED_SOURCES-1:0] routed_valid;
  logic      [ROUTED_SOURCES-1:0] routed_ready;
  hd_event_t [ROUTED_SOURCES-1:0] routed_rec;

  always_comb begin
    routed_valid = '0;
    routed_rec = '0;
    routed_valid[EVENT_SOURCES-1:0] = source_valid;
    routed_rec[EVENT_SOURCES-1:0] = source_rec;
  end

  assign source_ready = routed_ready[EVENT_SOURCES-1:0];

  hd_host_evt_routed u_routed (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_ns           (time_ns),
      .alert_rate        (alert_rate),
      .source_valid      (routed_valid),
      .source_ready      (routed_ready),
      .source_rec        (routed_rec),
      .err_hbm_read      (err_hbm_read),
      .err_hbm_write     (err_hbm_write),
      .err_poisoned      (err_poisoned),
      .err_host          (err_host),
      .out_valid         (out_valid),
      .out_ready         (out_ready),
      .out_rec           (out_rec),
      .out_more          (out_more),
      .stat_alert        (stat_alert),
      .stat_alert_dropped(stat_alert_dropped),
      .stat_eviction     (stat_eviction)
  );

endmodule
