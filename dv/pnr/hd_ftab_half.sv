// =============================================================================
// hd_ftab_half.sv: routed half-open netlist behind the RTL ports
// =============================================================================

// The half-open table is laid out with 128 sets (8,192 in the block). Its
// netlist, renamed hd_ftab_half_routed for these runs, takes the RTL's place
// through this shell, which stops a build at any other size.
module hd_ftab_half #(
    parameter  int SET_BITS = 13,
    localparam int SETS     = 1 << SET_BITS
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               op_valid,
    output logic                                               op_ready,
    input  hd_ftab_pkg::ftab_half_op_e                         op_kind,
    input  hd_ftab_pkg::ftab_half_req_e                        op_requester,
    input  logic                          [      SET_BITS-1:0] op_set,
    input  logic                          [               1:0] op_way,
    input  hd_ftab_pkg::ftab_half_entry_t                      op_entry,
    input  logic                          [hd_pkg::TIME_W-1:0] sweep_time,
    input  logic                          [              31:0] sweep_timeout,
    input  logic                          [hd_pkg::LOAD_W-1:0] load_number,
    output logic                                               result_valid,
    output logic                                               result_hit,
    output hd_ftab_pkg::ftab_half_entry_t                      result_entry,
    output logic                                               take_valid,
    output logic                                               take_hit,
    output logic                                               queue_valid,
    output logic                          [      SET_BITS+1:0] queue_way,
    output logic                                               refused,
    output logic                                               done_valid,
    output hd_ftab_pkg::ftab_half_req_e                        done_requester
);
  import hd_pkg::*;
  import hd_ftab_pkg::*;

  localparam int ROUTED_SET_BITS = 7;

  if (SET_BITS != ROUTED_SET_BITS) begin : g_set_bits
    $fatal(1, "hd_ftab_half was routed with SET_BITS = %0d, not %0d", ROUTED_SET_BITS, SET_BITS);
  end

  logic [$bits(done_requester)-1:0] routed_done_requester;

  assign done_requester = ftab_half_req_e'(routed_done_requester);

  hd_ftab_half_routed u_routed (
      .clk           (clk),
      .rst_n         (rst_n),
      .op_valid      (op_valid),
      .op_ready      (op_ready),
      .op_kind       (op_kind),
      .op_requester  (op_requester),
      .op_set        (op_set),
      .op_way        (op_way),
      .op_entry      (op_entry),
      .sweep_time    (sweep_time),
      .sweep_timeout (sweep_timeout),
      .load_number   (load_number),
      .result_valid  (result_valid),
      .result_hit    (result_hit),
      .result_entry  (result_entry),
      .take_valid    (take_valid),
      .take_hit      (take_hit),
      .queue_valid   (queue_valid),
      .queue_way     (queue_way),
      .refused       (refused),
      .done_valid    (done_valid),
      .done_requester(routed_done_requester)
  );

endmodule
