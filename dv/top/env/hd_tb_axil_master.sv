// =============================================================================
// hd_tb_axil_master.sv: register host with random channel timing
// =============================================================================

`timescale 1ns / 1ps

module hd_tb_axil_master (
    input  logic        clk,
    input  logic        rst_n,
    input  int          delay_max,
    input  int          ready_pct,
    output logic        awvalid,
    input  logic        awready,
    output logic [11:0] awaddr,
    output logic        wvalid,
    input  logic        wready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    input  logic        bvalid,
    output logic        bready,
    input  logic [ 1:0] bresp,
    output logic        arvalid,
    input  logic        arready,
    output logic [11:0] araddr,
    input  logic        rvalid,
    output logic        rready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp
);

  localparam logic [1:0] ABORTED = 2'b11;

  // Accesses are taken one at a time in call order. Each task drives at once
  // and samples at the following rising edges, so a call made just after a
  // rising edge is seen at the next one. A reset ends the access in flight,
  // which then returns the response code ABORTED.
  bit busy = 1'b0;

  initial begin
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b0;
  end

  function automatic int pick_delay();
    return (delay_max > 0) ? $urandom_range(delay_max) : 0;
  endfunction

  task automatic acquire();
    while (busy) begin
      @(posedge clk);
    end
    busy = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Channel drivers
  // ---------------------------------------------------------------------------

  task automatic drive_aw(logic [11:0] addr);
    repeat (pick_delay()) @(posedge clk);
    awaddr  <= addr;
    awvalid <= 1'b1;
    do @(posedge clk); while (!awready && rst_n);
    awvalid <= 1'b0;
  endtask

  task automatic drive_w(logic [31:0] data, logic [3:0] strobes);
    repeat (pick_delay()) @(posedge clk);
    wdata  <= data;
    wstrb  <= strobes;
    wvalid <= 1'b1;
    do @(posedge clk); while (!wready && rst_n);
    wvalid <= 1'b0;
  endtask

  task automatic take_b(output logic [1:0] resp);
    bready <= ($urandom_range(99) < ready_pct);
    forever begin
      @(posedge clk);
      if (!rst_n || (bvalid && bready)) begin
        resp = rst_n ? bresp : ABORTED;
        bready <= 1'b0;
        break;
      end
      bready <= ($urandom_range(99) < ready_pct);
    end
  endtask

  task automatic take_r(output logic [31:0] data, output logic [1:0] resp);
    rready <= ($urandom_range(99) < ready_pct);
    forever begin
      @(posedge clk);
      if (!rst_n || (rvalid && rready)) begin
        data = rdata;
        resp = rst_n ? rresp : ABORTED;
        rready <= 1'b0;
        break;
      end
      rready <= ($urandom_range(99) < ready_pct);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Accesses
  // ---------------------------------------------------------------------------

  task automatic write(logic [11:0] addr, logic [31:0] data, logic [3:0] strobes,
                       output logic [1:0] resp);
    acquire();
    fork
      drive_aw(addr);
      drive_w(data, strobes);
      take_b(resp);
    join
    busy = 1'b0;
  endtask

  task automatic read(logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
    acquire();
    repeat (pick_delay()) @(posedge clk);
    araddr  <= addr;
    arvalid <= 1'b1;
    fork
      begin
        do @(posedge clk); while (!arready && rst_n);
        arvalid <= 1'b0;
      end
      take_r(data, resp);
    join
    busy = 1'b0;
  endtask

endmodule
