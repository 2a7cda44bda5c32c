// =============================================================================
// hd_engine_ports.sv: descriptor and frame read ports shared by two lanes
// =============================================================================

module hd_engine_ports
  import hd_pkg::*;
#(
    localparam int DESC_TRACK_DEPTH  = 4,
    localparam int FRAME_TRACK_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    // Descriptors
    input  logic                [LANES-1:0]               desc_req_valid,
    output logic                [LANES-1:0]               desc_req_ready,
    input  logic                [LANES-1:0][HANDLE_W-1:0] desc_req_handle,
    output logic                [LANES-1:0]               desc_rsp_valid,
           hd_desc_rd_if.client                           desc_rd,

    // Frame beats
    input  logic                 [LANES-1:0]             frame_req_valid,
    output logic                 [LANES-1:0]             frame_req_ready,
    input  logic                 [LANES-1:0][PAGE_W-1:0] frame_req_page,
    input  logic                 [LANES-1:0][BEAT_W-1:0] frame_req_beat,
    output logic                 [LANES-1:0]             frame_rsp_valid,
           hd_frame_rd_if.client                         frame_rd
);

  // ---------------------------------------------------------------------------
  // Descriptor port
  // ---------------------------------------------------------------------------

  logic desc_pick;
  logic desc_in_ready;
  logic desc_track_lane;
  logic desc_last;

  assign desc_pick = (desc_req_valid[0] && desc_req_valid[1]) ? !desc_last : desc_req_valid[1];
  assign desc_req_ready[0] = desc_in_ready && !desc_pick;
  assign desc_req_ready[1] = desc_in_ready && desc_pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_last <= 1'b1;
    end else if (desc_req_valid != '0 && desc_in_ready) begin
      desc_last <= desc_pick;
    end
  end

  hd_reg_slice #(
      .WIDTH(HANDLE_W)
  ) u_desc_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (desc_req_valid != '0),
      .in_ready (desc_in_ready),
      .in_data  (desc_req_handle[desc_pick]),
      .out_valid(desc_rd.req_valid),
      .out_ready(desc_rd.req_ready),
      .out_data (desc_rd.req_handle)
  );

  // One request per lane is outstanding, so the tracking FIFO never fills
  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH(1),
      .DEPTH(DESC_TRACK_DEPTH)
  ) u_desc_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid ((desc_req_valid != '0) && desc_in_ready),
      .in_ready (),
      .in_data  (desc_pick),
      .out_valid(),
      .out_ready(desc_rd.rsp_valid),
      .out_data (desc_track_lane),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign desc_rsp_valid[0] = desc_rd.rsp_valid && !desc_track_lane;
  assign desc_rsp_valid[1] = desc_rd.rsp_valid && desc_track_lane;

  // ---------------------------------------------------------------------------
  // Frame port
  // ---------------------------------------------------------------------------

  logic frame_pick;
  logic frame_in_ready;
  logic frame_track_lane;
  logic frame_last;

  assign frame_pick = (frame_req_valid[0] && frame_req_valid[1]) ? !frame_last : frame_req_valid[1];
  assign frame_req_ready[0] = frame_in_ready && !frame_pick;
  assign frame_req_ready[1] = frame_in_ready && frame_pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_last <= 1'b1;
    end else if (frame_req_valid != '0 && frame_in_ready) begin
      frame_last <= frame_pick;
    end
  end

  hd_reg_slice #(
      .WIDTH(PAGE_W + BEAT_W)
  ) u_frame_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (frame_req_valid != '0),
      .in_ready (frame_in_ready),
      .in_data  ({frame_req_page[frame_pick], frame_req_beat[frame_pick]}),
      .out_valid(frame_rd.req_valid),
      .out_ready(frame_rd.req_ready),
      .out_data ({frame_rd.req_page, frame_rd.req_beat})
  );

  // Each lane's beat credits bound its requests in flight, so the tracking
  // FIFO never fills
  /* verilator lint_off PINCONNECTEMPTY */
  hd_fifo #(
      .WIDTH(1),
      .DEPTH(FRAME_TRACK_DEPTH)
  ) u_frame_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid ((frame_req_valid != '0) && frame_in_ready),
      .in_ready (),
      .in_data  (frame_pick),
      .out_valid(),
      .out_ready(frame_rd.rsp_valid),
      .out_data (frame_track_lane),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign frame_rsp_valid[0] = frame_rd.rsp_valid && !frame_track_lane;
  assign frame_rsp_valid[1] = frame_rd.rsp_valid && frame_track_lane;

endmodule
