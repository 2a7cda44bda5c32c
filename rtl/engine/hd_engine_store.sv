// =============================================================================
// hd_engine_store.sv: segment store requests and deliveries of one engine
// =============================================================================

module hd_engine_store
  import hd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lanes
    input logic [LANES-1:0]             lane_idle,
    input logic [LANES-1:0][CELL_W-1:0] lane_cell,

    input  logic             [LANES-1:0] hold_valid,
    output logic             [LANES-1:0] hold_grant,
    input  hd_hold_req_t     [LANES-1:0] hold_req,
    output logic             [LANES-1:0] hold_rsp_valid,
    output hd_hold_rsp_t                 hold_rsp,
    input  logic             [LANES-1:0] flow_valid,
    output logic             [LANES-1:0] flow_grant,
    input  hd_seg_flow_req_t [LANES-1:0] flow_req,
    output logic             [LANES-1:0] flow_rsp_valid,
    output hd_seg_flow_rsp_t             flow_rsp,

    output logic    [LANES-1:0] dlv_valid,
    output hd_dlv_t [LANES-1:0] dlv,
    input  logic    [LANES-1:0] dlv_pop,

    // Credit for a finished read-back frame
    input logic              credit,
    input logic [CELL_W-1:0] credit_cell,

    // Segment store
    hd_seg_hold_if.tcp seg_hold,
    hd_seg_flow_if.tcp seg_flow,
    hd_seg_dlv_if.lane seg_dlv
);

  // Skipped ranges and END are not bounded by credits. A flow has at most
  // eight runs over both directions, so a run brings at most eight skipped
  // ranges, two frames ahead of the lane and END.
  localparam int DELIVERY_DEPTH = 16;

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  logic hold_pick;
  logic hold_last;
  logic hold_in_ready;
  logic flow_pick;
  logic flow_last;
  logic flow_in_ready;

  assign hold_pick = (hold_valid[0] && hold_valid[1]) ? !hold_last : hold_valid[1];
  assign hold_grant[0] = hold_in_ready && hold_valid[0] && !hold_pick;
  assign hold_grant[1] = hold_in_ready && hold_valid[1] && hold_pick;

  assign flow_pick = (flow_valid[0] && flow_valid[1]) ? !flow_last : flow_valid[1];
  assign flow_grant[0] = flow_in_ready && flow_valid[0] && !flow_pick;
  assign flow_grant[1] = flow_in_ready && flow_valid[1] && flow_pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_last <= 1'b1;
      flow_last <= 1'b1;
    end else begin
      if (hold_grant != '0) begin
        hold_last <= hold_pick;
      end
      if (flow_grant != '0) begin
        flow_last <= flow_pick;
      end
    end
  end

  hd_reg_slice #(
      .WIDTH($bits(hd_hold_req_t))
  ) u_hold_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hold_valid != '0),
      .in_ready (hold_in_ready),
      .in_data  (hold_req[hold_pick]),
      .out_valid(seg_hold.req_valid),
      .out_ready(seg_hold.req_ready),
      .out_data (seg_hold.req)
  );

  hd_reg_slice #(
      .WIDTH($bits(hd_seg_flow_req_t))
  ) u_flow_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (flow_valid != '0),
      .in_ready (flow_in_ready),
      .in_data  (flow_req[flow_pick]),
      .out_valid(seg_flow.req_valid),
      .out_ready(seg_flow.req_ready),
      .out_data (seg_flow.req)
  );

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  // Each lane holds a different cell, so the cell names the lane
  logic hold_rsp_q;
  logic flow_rsp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_rsp_q <= 1'b0;
      flow_rsp_q <= 1'b0;
    end else begin
      hold_rsp_q <= seg_hold.rsp_valid;
      flow_rsp_q <= seg_flow.rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    hold_rsp <= seg_hold.rsp;
    flow_rsp <= seg_flow.rsp;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_rsp
    assign hold_rsp_valid[lane] = hold_rsp_q && !lane_idle[lane] &&
        lane_cell[lane] == hold_rsp.cell_index;
    assign flow_rsp_valid[lane] = flow_rsp_q && !lane_idle[lane] &&
        lane_cell[lane] == flow_rsp.cell_index;
  end

  // ---------------------------------------------------------------------------
  // Deliveries
  // ---------------------------------------------------------------------------

  logic                dlv_q_valid;
  hd_dlv_t             dlv_q;
  logic    [LANES-1:0] dlv_push;
  logic    [LANES-1:0] dlv_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dlv_q_valid <= 1'b0;
    end else begin
      dlv_q_valid <= seg_dlv.valid;
    end
  end

  always_ff @(posedge clk) begin
    dlv_q <= seg_dlv.dlv;
  end

  // A skipped range is queued with seq at its end, the point the lane moves
  // to, so no add follows the queue's read mux. The add has a stage of its
  // own, because the queues' write decode follows it.
  logic    dlv_entry_valid;
  hd_dlv_t dlv_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dlv_entry_valid <= 1'b0;
    end else begin
      dlv_entry_valid <= dlv_q_valid;
    end
  end

  always_ff @(posedge clk) begin
    dlv_entry <= dlv_q;
    if (dlv_q.kind == DLV_SKIP) begin
      dlv_entry.seq <= dlv_q.seq + dlv_q.length;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_dlv
    assign dlv_push[lane] = dlv_entry_valid && !lane_idle[lane] &&
        lane_cell[lane] == dlv_entry.cell_index;

    /* verilator lint_off PINCONNECTEMPTY */
    hd_fifo #(
        .WIDTH($bits(hd_dlv_t)),
        .DEPTH(DELIVERY_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (dlv_push[lane]),
        .in_ready (dlv_room[lane]),
        .in_data  (dlv_entry),
        .out_valid(dlv_valid[lane]),
        .out_ready(dlv_pop[lane]),
        .out_data (dlv[lane]),
        .count    ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seg_dlv.credit <= 1'b0;
    end else begin
      seg_dlv.credit <= credit;
    end
  end

  always_ff @(posedge clk) begin
    seg_dlv.credit_cell <= credit_cell;
  end

endmodule
