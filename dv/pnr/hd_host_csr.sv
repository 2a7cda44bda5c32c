// =============================================================================
// hd_host_csr.sv: routed register netlist behind the RTL ports
// =============================================================================

// The routed netlist of hd_host_csr has the register interface as flat
// ports, so a netlist run of the host tests puts this module in the RTL's
// place and renames the netlist's module hd_host_csr_routed.
module hd_host_csr
  import hd_pkg::*;
#(
    localparam int COUNTER_INDEX_W = $clog2(COUNTERS)
) (
    input logic clk,
    input logic rst_n,
    input logic time_bit_10,

    hd_axil_if.slave csr,

    // Configuration
    output hd_cfg_t cfg,

    // Control and status
    input  logic        drained,
    input  logic        clear_busy,
    output logic        clear_start,
    input  logic [15:0] pages_in_use,

    // Loader
    output logic                   load_start,
    output logic [HOST_ADDR_W-1:0] load_address,
    input  logic                   load_busy,
    input  logic                   load_done,
    input  logic                   load_error,
    output logic [     LOAD_W-1:0] load_number,
    input  logic [     LOAD_W-1:0] load_floor,

    // Errors
    input logic err_hbm_read,
    input logic err_hbm_write,
    input logic err_poisoned,
    input logic err_host,
    input logic err_table_full,

    // Rings
    output logic [1:0][HOST_ADDR_W-1:0] ring_base,
    output logic [1:0][            4:0] ring_size_log2,
    output logic [1:0][HOST_ADDR_W-1:0] ring_prod_address,
    output logic [1:0][           31:0] ring_cons,
    input  logic [1:0][            3:0] ring_records,

    // Counters
    output logic [COUNTER_INDEX_W-1:0] counter_index,
    input  logic [               63:0] counter_value,

    output logic irq
);

  hd_host_csr_routed u_routed (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_bit_10      (time_bit_10),
      .cfg              (cfg),
      .drained          (drained),
      .clear_busy       (clear_busy),
      .clear_start      (clear_start),
      .pages_in_use     (pages_in_use),
      .load_start       (load_start),
      .load_address     (load_address),
      .load_busy        (load_busy),
      .load_done        (load_done),
      .load_error       (load_error),
      .load_number      (load_number),
      .load_floor       (load_floor),
      .err_hbm_read     (err_hbm_read),
      .err_hbm_write    (err_hbm_write),
      .err_poisoned     (err_poisoned),
      .err_host         (err_host),
      .err_table_full   (err_table_full),
      .ring_base        (ring_base),
      .ring_size_log2   (ring_size_log2),
      .ring_prod_address(ring_prod_address),
      .ring_cons        (ring_cons),
      .ring_records     (ring_records),
      .counter_index    (counter_index),
      .counter_value    (counter_value),
      .irq              (irq),
      .\csr.awvalid     (csr.awvalid),
      .\csr.awaddr      (csr.awaddr),
      .\csr.awready     (csr.awready),
      .\csr.wvalid      (csr.wvalid),
      .\csr.wdata       (csr.wdata),
      .\csr.wstrb       (csr.wstrb),
      .\csr.wready      (csr.wready),
      .\csr.bvalid      (csr.bvalid),
      .\csr.bresp       (csr.bresp),
      .\csr.bready      (csr.bready),
      .\csr.arvalid     (csr.arvalid),
      .\csr.araddr      (csr.araddr),
      .\csr.arready     (csr.arready),
      .\csr.rvalid      (csr.rvalid),
      .\csr.rdata       (csr.rdata),
      .\csr.rresp       (csr.rresp),
      .\csr.rready      (csr.rready)
  );

endmodule
