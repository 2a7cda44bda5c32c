// =============================================================================
// hd_mem_port.sv: response staging of one client port
// =============================================================================

// Write responses go ahead of read lines. The FIFOs never overflow, because
// their sources take a credit for every entry they push. The response leaves
// through a register slice, so the client's ready stops at the slice and the
// port's pick reaches no client.
module hd_mem_port
  import hd_pkg::*;
  import hd_mem_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    read_push,
    input  hd_mem_rsp_t             read_rsp,
    input  logic                    write_push,
    input  logic        [TAG_W-1:0] write_tag,
    input  logic                    write_error,
    output logic                    read_pop,
    output logic                    write_pop,
    output logic                    rsp_valid,
    output hd_mem_rsp_t             rsp,
    input  logic                    rsp_ready
);

  localparam int READ_W = $bits(hd_mem_rsp_t);
  localparam int WRITE_W = TAG_W + 1;

  logic                                          read_valid;
  hd_mem_rsp_t                                   read_head;
  logic                                          write_valid;
  logic        [                    WRITE_W-1:0] write_head;
  logic                                          pick_write;
  logic                                          stage_valid;
  logic                                          stage_ready;
  hd_mem_rsp_t                                   stage_rsp;

  // The credits stand in for the ready and count outputs
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                          read_in_ready;
  logic                                          write_in_ready;
  logic        [ $clog2(READ_RSP_DEPTH + 1)-1:0] read_count;
  logic        [$clog2(WRITE_RSP_DEPTH + 1)-1:0] write_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hd_fifo #(
      .WIDTH(READ_W),
      .DEPTH(READ_RSP_DEPTH)
  ) u_read_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_push),
      .in_ready (read_in_ready),
      .in_data  (read_rsp),
      .out_valid(read_valid),
      .out_ready(read_pop),
      .out_data (read_head),
      .count    (read_count)
  );

  hd_fifo #(
      .WIDTH(WRITE_W),
      .DEPTH(WRITE_RSP_DEPTH)
  ) u_write_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (write_push),
      .in_ready (write_in_ready),
      .in_data  ({write_tag, write_error}),
      .out_valid(write_valid),
      .out_ready(write_pop),
      .out_data (write_head),
      .count    (write_count)
  );

  // ---------------------------------------------------------------------------
  // Pick
  // ---------------------------------------------------------------------------

  assign pick_write  = write_valid;
  assign write_pop   = pick_write && stage_ready && rst_n;
  assign read_pop    = read_valid && !pick_write && stage_ready && rst_n;
  assign stage_valid = (read_valid || write_valid) && rst_n;

  always_comb begin
    stage_rsp = read_head;
    if (pick_write) begin
      stage_rsp       = '0;
      stage_rsp.write = 1'b1;
      stage_rsp.tag   = write_head[WRITE_W-1:1];
      stage_rsp.last  = 1'b1;
      stage_rsp.error = write_head[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Response slice
  // ---------------------------------------------------------------------------

  logic [READ_W-1:0] slice_rsp;

  hd_reg_slice #(
      .WIDTH(READ_W)
  ) u_rsp_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_valid),
      .in_ready (stage_ready),
      .in_data  (stage_rsp),
      .out_valid(rsp_valid),
      .out_ready(rsp_ready),
      .out_data (slice_rsp)
  );

  assign rsp = hd_mem_rsp_t'(slice_rsp);

endmodule
