// =============================================================================
// hd_axi_if.sv: AXI4 master bundle
// =============================================================================

interface hd_axi_if #(
    parameter int ADDR_W = 40,
    parameter int DATA_W = 512,
    parameter int ID_W   = 8
);
  logic                awvalid;
  logic                awready;
  logic [    ID_W-1:0] awid;
  logic [  ADDR_W-1:0] awaddr;
  logic [         7:0] awlen;
  logic [         2:0] awsize;
  logic [         1:0] awburst;
  logic                wvalid;
  logic                wready;
  logic [  DATA_W-1:0] wdata;
  logic [DATA_W/8-1:0] wstrb;
  logic                wlast;
  logic                bvalid;
  logic                bready;
  logic [    ID_W-1:0] bid;
  logic [         1:0] bresp;
  logic                arvalid;
  logic                arready;
  logic [    ID_W-1:0] arid;
  logic [  ADDR_W-1:0] araddr;
  logic [         7:0] arlen;
  logic [         2:0] arsize;
  logic [         1:0] arburst;
  logic                rvalid;
  logic                rready;
  logic [    ID_W-1:0] rid;
  logic [  DATA_W-1:0] rdata;
  logic [         1:0] rresp;
  logic                rlast;

  modport master(
      output awvalid,
      output awid,
      output awaddr,
      output awlen,
      output awsize,
      output awburst,
      input awready,
      output wvalid,
      output wdata,
      output wstrb,
      output wlast,
      input wready,
      input bvalid,
      input bid,
      input bresp,
      output bready,
      output arvalid,
      output arid,
      output araddr,
      output arlen,
      output arsize,
      output arburst,
      input arready,
      input rvalid,
      input rid,
      input rdata,
      input rresp,
      input rlast,
      output rready
  );
  modport slave(
      input awvalid,
      input awid,
      input awaddr,
      input awlen,
      input awsize,
      input awburst,
      output awready,
      input wvalid,
      input wdata,
      input wstrb,
      input wlast,
      output wready,
      output bvalid,
      output bid,
      output bresp,
      input bready,
      input arvalid,
      input arid,
      input araddr,
      input arlen,
      input arsize,
      input arburst,
      output arready,
      output rvalid,
      output rid,
      output rdata,
      output rresp,
      output rlast,
      input rready
  );
endinterface
