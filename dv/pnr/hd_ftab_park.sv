// =============================================================================
// hd_ftab_park.sv: routed retry queue netlist behind the RTL ports
// =============================================================================

// The retry queue is laid out for 128 half-open sets (8,192 in the block),
// the fewest that keep it in a RAM. Its netlist, renamed hd_ftab_park_routed
// for these runs, takes the RTL's place through this shell, which stops a
// build at any other size.
module hd_ftab_park #(
    parameter  int SET_BITS    = 13,
    parameter  int RETRY_GAP   = 16,
    parameter  int RETRY_QUIET = 1024,
    localparam int WAY_W       = SET_BITS + 2
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               hold,
    input  logic                          [hd_pkg::TIME_W-1:0] time_ns,
    input  logic                                               refusal,
    // ways that became parked
    input  logic                                               queue_valid,
    input  logic                          [         WAY_W-1:0] queue_way,
    // takes from the half-open table
    output logic                                               take_valid,
    input  logic                                               take_ready,
    output logic                          [      SET_BITS-1:0] take_set,
    output logic                          [               1:0] take_way,
    input  logic                                               take_done,
    input  logic                                               take_hit,
    // of the entry only the key line is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  hd_ftab_pkg::ftab_half_entry_t                      take_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    // retry tasks
    output logic                                               control_valid,
    input  logic                                               control_ready,
    output hd_pkg::hd_lookup_t                                 control_req
);
  import hd_pkg::*;
  import hd_ftab_pkg::*;

  localparam int ROUTED_SET_BITS = 7;

  if (SET_BITS != ROUTED_SET_BITS) begin : g_set_bits
    $fatal(1, "hd_ftab_park was routed with SET_BITS = %0d, not %0d", ROUTED_SET_BITS, SET_BITS);
  end

  hd_ftab_park_routed u_routed (
      .clk          (clk),
      .rst_n        (rst_n),
      .hold         (hold),
      .time_ns      (time_ns),
      .refusal      (refusal),
      .queue_valid  (queue_valid),
      .queue_way    (queue_way),
      .take_valid   (take_valid),
      .take_ready   (take_ready),
      .take_set     (take_set),
      .take_way     (take_way),
      .take_done    (take_done),
      .take_hit     (take_hit),
      .take_entry   (take_entry),
      .control_valid(control_valid),
      .control_ready(control_ready),
      .control_req  (control_req)
  );

endmodule
