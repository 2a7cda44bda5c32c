// =============================================================================
// hd_ftab_own.sv: routed own-key netlist behind the RTL ports
// =============================================================================

// The write-back operations build the own-key reads with their size given,
// which a netlist can't take. Its netlist, renamed hd_ftab_own_routed for
// these runs, takes the RTL's place through this shell, which stops a build
// at another size.
module hd_ftab_own #(
    parameter  int ENTRIES = 8,
    localparam int INDEX_W = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,
    input logic [hd_pkg::HBM_LINE_ADDR_W-1:0] table_line_base,
    output logic empty,
    // entry from the head of the queue
    output logic load_ready,
    input logic load,
    input hd_pkg::hd_ftab_wb_t load_op,
    input logic [hd_ftab_pkg::CANDIDATES-1:0] load_own,
    input logic [hd_ftab_pkg::CANDIDATES-1:0][hd_pkg::SLOT_W-1:0] load_slots,
    input logic [hd_pkg::SLOT_W-1:0] load_free,
    // slots held against other inserts
    output logic [ENTRIES-1:0] held_valid,
    output logic [ENTRIES-1:0][hd_pkg::SLOT_W-1:0] held_slot,
    // candidates of each entry, which a relocation must not move meanwhile
    output logic [ENTRIES-1:0][hd_ftab_pkg::CANDIDATES-1:0][hd_pkg::SLOT_W-1:0] held_candidates,
    // key-line reads on the table port
    output logic read_valid,
    input logic read_ready,
    output hd_pkg::hd_mem_req_t read_req,
    input logic rsp_valid,
    // a response names its entry and bucket by tag, and only the key line's
    // validity and key are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input hd_pkg::hd_mem_rsp_t rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    // decided inserts to the work stage
    output logic done_valid,
    input logic done_take,
    output hd_pkg::hd_ftab_wb_t done_op,
    output logic [hd_pkg::SLOT_W-1:0] done_slot,
    // inserts whose read failed, to a mover
    output logic retry_valid,
    input logic retry_take,
    output hd_pkg::hd_ftab_wb_t retry_op
);
  import hd_pkg::*;
  import hd_ftab_pkg::*;

  localparam int ROUTED_ENTRIES = 8;

  if (ENTRIES != ROUTED_ENTRIES) begin : g_entries
    $fatal(1, "hd_ftab_own was routed with ENTRIES = %0d, not %0d", ROUTED_ENTRIES, ENTRIES);
  end

  hd_ftab_own_routed u_routed (
      .clk            (clk),
      .rst_n          (rst_n),
      .table_line_base(table_line_base),
      .empty          (empty),
      .load_ready     (load_ready),
      .load           (load),
      .load_op        (load_op),
      .load_own       (load_own),
      .load_slots     (load_slots),
      .load_free      (load_free),
      .held_valid     (held_valid),
      .held_slot      (held_slot),
      .held_candidates(held_candidates),
      .read_valid     (read_valid),
      .read_ready     (read_ready),
      .read_req       (read_req),
      .rsp_valid      (rsp_valid),
      .rsp            (rsp),
      .done_valid     (done_valid),
      .done_take      (done_take),
      .done_op        (done_op),
      .done_slot      (done_slot),
      .retry_valid    (retry_valid),
      .retry_take     (retry_take),
      .retry_op       (retry_op)
  );

endmodule
