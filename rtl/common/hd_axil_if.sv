// =============================================================================
// hd_axil_if.sv: AXI4-Lite register bus
// =============================================================================

interface hd_axil_if;
  import hd_pkg::*;

  logic                  awvalid;
  logic                  awready;
  logic [CSR_ADDR_W-1:0] awaddr;
  logic                  wvalid;
  logic                  wready;
  logic [CSR_DATA_W-1:0] wdata;
  logic [           3:0] wstrb;
  logic                  bvalid;
  logic                  bready;
  logic [           1:0] bresp;
  logic                  arvalid;
  logic                  arready;
  logic [CSR_ADDR_W-1:0] araddr;
  logic                  rvalid;
  logic                  rready;
  logic [CSR_DATA_W-1:0] rdata;
  logic [           1:0] rresp;

  modport master(
      output awvalid,
      output awaddr,
      input awready,
      output wvalid,
      output wdata,
      output wstrb,
      input wready,
      input bvalid,
      input bresp,
      output bready,
      output arvalid,
      output araddr,
      input arready,
      input rvalid,
      input rdata,
      input rresp,
      output rready
  );
  modport slave(
      input awvalid,
      input awaddr,
      output awready,
      input wvalid,
      input wdata,
      input wstrb,
      output wready,
      output bvalid,
      output bresp,
      input bready,
      input arvalid,
      input araddr,
      output arready,
      output rvalid,
      output rdata,
      output rresp,
      input rready
  );
endinterface
