// =============================================================================
// hd_age_mem.sv: timer port requests and response routing
// =============================================================================

// Every response sink has its room reserved before its read goes out.
module hd_age_mem
  import hd_pkg::*;
#(
    parameter int READ_TAG_W = 5,
    parameter int WALK_W     = 3
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [HBM_LINE_ADDR_W-1:0] timer_line_base,

    // Block lines
    input  logic                       line_valid,
    output logic                       line_ready,
    input  logic [HBM_LINE_ADDR_W-1:0] line_address,
    input  logic [         LINE_W-1:0] line_data,

    // Chain pushes
    input  logic                               push_valid,
    output logic                               push_ready,
    input  logic           [TIMER_BLOCK_W-1:0] push_block,
    input  hd_timer_link_t                     push_link,

    // Reads
    input  logic                       walk_read_valid,
    output logic                       walk_read_ready,
    input  logic [  TIMER_BLOCK_W-1:0] walk_read_block,
    input  logic [         WALK_W-1:0] walk_read_walk,
    input  logic                       chain_read_valid,
    output logic                       chain_read_ready,
    input  logic [  TIMER_BLOCK_W-1:0] chain_read_block,
    input  logic                       read_valid,
    output logic                       read_ready,
    input  logic [HBM_LINE_ADDR_W-1:0] read_line,
    input  logic [     READ_TAG_W-1:0] read_tag,

    // Responses
    output logic walk_rsp_valid,
    output logic chain_rsp_valid,
    output logic record_rsp_valid,

    hd_mem_if.client mem
);

  localparam int SOURCES = 5;
  localparam int SRC_LINE = 0;
  localparam int SRC_PUSH = 1;
  localparam int SRC_WALK = 2;
  localparam int SRC_CHAIN = 3;
  localparam int SRC_RECORD = 4;
  localparam int WORD_BYTES = 8;
  localparam logic [TAG_W-1:0] TAG_WALK = TAG_W'(0);
  localparam logic [TAG_W-1:0] TAG_CHAIN = TAG_W'(1) << (TAG_W - 2);
  localparam logic [TAG_W-1:0] TAG_RECORD = TAG_W'(1) << (TAG_W - 1);

  if (WALK_W > TAG_W - 2 || READ_TAG_W > TAG_W - 1) begin : g_tag_check
    $error("walk numbers and record read tags must fit below the tag's source bits");
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  logic        [SOURCES-1:0] request;
  logic        [SOURCES-1:0] grant;
  // The one-hot grant drives the select
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [        2:0] grant_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      grant_valid;
  logic                      load;
  hd_mem_req_t [SOURCES-1:0] candidate;
  hd_mem_req_t               chosen;

  assign request = {read_valid, chain_read_valid, walk_read_valid, push_valid, line_valid};
  assign load = grant_valid && (!mem.req_valid || mem.req_ready) && rst_n;

  hd_arb_rr #(
      .N(SOURCES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (load),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  always_comb begin
    candidate = '0;

    candidate[SRC_LINE].write = 1'b1;
    candidate[SRC_LINE].group_last = 1'b1;
    candidate[SRC_LINE].line = line_address;
    candidate[SRC_LINE].data = line_data;
    candidate[SRC_LINE].strobe = '1;

    candidate[SRC_PUSH].write = 1'b1;
    candidate[SRC_PUSH].group_last = 1'b1;
    candidate[SRC_PUSH].line = timer_line_base + HBM_LINE_ADDR_W'(push_block);
    candidate[SRC_PUSH].data[63:0] = push_link;
    candidate[SRC_PUSH].strobe[WORD_BYTES-1:0] = '1;

    candidate[SRC_WALK].line = timer_line_base + HBM_LINE_ADDR_W'(walk_read_block);
    candidate[SRC_WALK].tag = TAG_WALK | TAG_W'(walk_read_walk);
    candidate[SRC_WALK].group_last = 1'b1;

    candidate[SRC_CHAIN].line = timer_line_base + HBM_LINE_ADDR_W'(chain_read_block);
    candidate[SRC_CHAIN].tag = TAG_CHAIN;
    candidate[SRC_CHAIN].group_last = 1'b1;

    candidate[SRC_RECORD].line = read_line;
    candidate[SRC_RECORD].lines_minus_one = 2'd1;
    candidate[SRC_RECORD].tag = TAG_RECORD | TAG_W'(read_tag);
    candidate[SRC_RECORD].group_last = 1'b1;
  end

  always_comb begin
    chosen = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (grant[source]) begin
        chosen = candidate[source];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem.req_valid <= 1'b0;
    end else if (load) begin
      mem.req_valid <= 1'b1;
    end else if (mem.req_ready) begin
      mem.req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      mem.req <= chosen;
    end
  end

  assign line_ready       = load && grant[SRC_LINE];
  assign push_ready       = load && grant[SRC_PUSH];
  assign walk_read_ready  = load && grant[SRC_WALK];
  assign chain_read_ready = load && grant[SRC_CHAIN];
  assign read_ready       = load && grant[SRC_RECORD];

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  // Write answers carry nothing the wheel needs
  logic read_rsp;

  assign mem.rsp_ready    = rst_n;
  assign read_rsp         = mem.rsp_valid && !mem.rsp.write;
  assign walk_rsp_valid   = read_rsp && mem.rsp.tag[TAG_W-1:TAG_W-2] == 2'b00;
  assign chain_rsp_valid  = read_rsp && mem.rsp.tag[TAG_W-1:TAG_W-2] == 2'b01;
  assign record_rsp_valid = read_rsp && mem.rsp.tag[TAG_W-1];

endmodule
