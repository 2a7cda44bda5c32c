// =============================================================================
// hd_age_mem.sv: timer port requests and response routing
// =============================================================================

// An arm is two writes, its block entry and then the flow's timer field, and
// arms leave in wheel order, so timer field writes keep that order. Every
// response sink has its room reserved before its read goes out.
module hd_age_mem
  import hd_pkg::*;
#(
    parameter int VISIT_W = 5,
    parameter int WALK_W  = 3
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       clear,
    input logic [HBM_LINE_ADDR_W-1:0] table_line_base,
    input logic [HBM_LINE_ADDR_W-1:0] timer_line_base,

    // Arm writes
    input  logic                                write_valid,
    output logic                                write_ready,
    input  logic            [TIMER_BLOCK_W-1:0] write_block,
    input  logic            [              2:0] write_word,
    input  logic                                write_link,
    input  hd_timer_link_t                      write_link_data,
    input  hd_timer_entry_t                     write_entry,
    input  logic            [       TICK_W-1:0] write_tick,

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
    input  logic [        VISIT_W-1:0] read_visit,

    // Responses
    output logic walk_rsp_valid,
    output logic chain_rsp_valid,
    output logic record_rsp_valid,

    hd_mem_if.client mem
);

  localparam int SOURCES = 5;
  localparam int SRC_ARM = 0;
  localparam int SRC_PUSH = 1;
  localparam int SRC_WALK = 2;
  localparam int SRC_CHAIN = 3;
  localparam int SRC_RECORD = 4;
  localparam int WORD_BYTES = 8;
  localparam logic [TAG_W-1:0] TAG_WALK = TAG_W'(0);
  localparam logic [TAG_W-1:0] TAG_CHAIN = TAG_W'(1) << (TAG_W - 2);
  localparam logic [TAG_W-1:0] TAG_RECORD = TAG_W'(1) << (TAG_W - 1);

  if (WALK_W > TAG_W - 2 || VISIT_W > TAG_W - 1) begin : g_tag_check
    $error("walk and visit numbers must fit below the tag's source bits");
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  logic                      key_phase;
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

  assign request = {read_valid, chain_read_valid, walk_read_valid, push_valid, write_valid};
  assign load = grant_valid && (!mem.req_valid || mem.req_ready) && rst_n;

  hd_arb_rr #(
      .N(SOURCES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (load && !(grant[SRC_ARM] && !key_phase)),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  always_comb begin
    candidate = '0;

    // Arm: block entry, then the key line's timer field
    candidate[SRC_ARM].write = 1'b1;
    candidate[SRC_ARM].group_last = 1'b1;
    if (!key_phase) begin
      candidate[SRC_ARM].line = timer_line_base + HBM_LINE_ADDR_W'(write_block);
      candidate[SRC_ARM].data[64*write_word+:64] = write_entry;
      candidate[SRC_ARM].strobe[WORD_BYTES*write_word+:WORD_BYTES] = '1;
      if (write_link) begin
        candidate[SRC_ARM].data[63:0] = write_link_data;
        candidate[SRC_ARM].strobe[WORD_BYTES-1:0] = '1;
      end
    end else begin
      candidate[SRC_ARM].line = table_line_base + HBM_LINE_ADDR_W'({write_entry.slot, 1'b0});
      candidate[SRC_ARM].data[15:0] = {1'b1, 3'b000, write_tick};
      candidate[SRC_ARM].strobe[1:0] = 2'b11;
    end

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
    candidate[SRC_RECORD].tag = TAG_RECORD | TAG_W'(read_visit);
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
      key_phase     <= 1'b0;
    end else begin
      if (load) begin
        mem.req_valid <= 1'b1;
      end else if (mem.req_ready) begin
        mem.req_valid <= 1'b0;
      end
      // A clear empties the write queue, which may drop an arm between its
      // two writes, so the next arm must start again with its block write
      if (clear) begin
        key_phase <= 1'b0;
      end else if (load && grant[SRC_ARM]) begin
        key_phase <= !key_phase;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      mem.req <= chosen;
    end
  end

  assign write_ready      = load && grant[SRC_ARM] && key_phase;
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
