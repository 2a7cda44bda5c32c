// =============================================================================
// hd_ram_array_free.sv: macro RAM with free read data for proofs
// =============================================================================

// Stands in for the macro RAM when hd_cmgr is proved. The frame page counts
// only choose between join and drop, so any value the solver picks is a
// superset of the real behaviour.
module hd_ram_array #(
    parameter  int WIDTH         = 32,
    parameter  int DEPTH         = 1024,
    parameter  int MASK_WIDTH    = 1,
    parameter  bit SINGLE_PORT   = 1'b0,
    localparam int ADDRESS_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                     clk,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] write_address,
    input  logic [        WIDTH-1:0] write_data,
    input  logic [   MASK_WIDTH-1:0] write_mask,
    input  logic                     read_enable,
    input  logic [ADDRESS_WIDTH-1:0] read_address,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [        WIDTH-1:0] read_data
);

  // Left undriven, so the proof script makes it a free input
  logic [WIDTH-1:0] free_data;

  assign read_data = free_data;

endmodule
