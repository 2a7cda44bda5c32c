// =============================================================================
// hd_mem_order.sv: client request slices kept in line order
// =============================================================================

// A request is accepted when its client's slice takes it. A write then goes
// to the queue after every older write to its line held in another slice, and
// a read after every older write to any of its lines, so the queue sees the
// writes of a line and the reads behind them in the order the slices took
// them. Of two writes to one line taken in one cycle, the lower client goes
// first, and a read taken in the cycle of a write to its line goes after it.
// A read may still pass an older read or be passed by a newer write.
module hd_mem_order
  import hd_pkg::*;
  import hd_mem_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // Client ports
    input  logic        [CLIENTS-1:0]   in_valid,
    output logic        [CLIENTS-1:0]   in_ready,
    input  hd_mem_req_t [CLIENTS-1:0]   in_req,
    // Arbiters
    output logic        [CLIENTS-1:0]   out_valid,
    input  logic        [CLIENTS-1:0]   out_ready,
    output hd_mem_req_t [CLIENTS-1:0]   out_req
);

  localparam int DEPTH = 2;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int PEERS = CLIENTS - 1;
  localparam int REQ_W = $bits(hd_mem_req_t);

  // Lines of a 4 KB page, which no read crosses
  localparam int PAGE_LINE_W = 6;

  // A request follows an older write to a line that it touches
  function automatic logic goes_after(logic request_write, logic [HBM_LINE_ADDR_W-1:0] request_line,
                                      logic [1:0] request_lines_minus_one, logic older_write,
                                      logic [HBM_LINE_ADDR_W-1:0] older_line);
    logic [PAGE_LINE_W-1:0] offset;
    logic                   same_page;
    logic                   in_read;
    offset = older_line[PAGE_LINE_W-1:0] - request_line[PAGE_LINE_W-1:0];
    same_page = older_line[HBM_LINE_ADDR_W-1:PAGE_LINE_W] ==
        request_line[HBM_LINE_ADDR_W-1:PAGE_LINE_W];
    in_read = same_page && (older_line[PAGE_LINE_W-1:0] >= request_line[PAGE_LINE_W-1:0]) &&
        (offset <= PAGE_LINE_W'(request_lines_minus_one));
    if (!older_write) begin
      return 1'b0;
    end
    return request_write ? (older_line == request_line) : in_read;
  endfunction

  // ---------------------------------------------------------------------------
  // Slice views
  // ---------------------------------------------------------------------------

  logic        [CLIENTS-1:0]                   push;
  logic        [CLIENTS-1:0]                   pop;
  logic        [CLIENTS-1:0][  DEPTH-1:0]      held_valid;
  hd_mem_req_t [CLIENTS-1:0][  DEPTH-1:0]      held_req;
  logic        [CLIENTS-1:0][COUNT_W-1:0]      held_count;

  assign push = in_valid & in_ready;
  assign pop  = out_valid & out_ready;

  // ---------------------------------------------------------------------------
  // Slices
  // ---------------------------------------------------------------------------

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    logic [PEERS-1:0][  DEPTH-1:0] after_held;
    logic [PEERS-1:0]              after_new;
    logic [PEERS-1:0][COUNT_W-1:0] peer_count;
    logic [PEERS-1:0]              peer_pop;
    logic [DEPTH-1:0][  REQ_W-1:0] slice_held;
    logic [  REQ_W-1:0]            slice_out;

    // Peer q is client q below c and client q + 1 from c on
    for (genvar q = 0; q < PEERS; q++) begin : g_peer
      localparam int P = (q < c) ? q : q + 1;

      for (genvar k = 0; k < DEPTH; k++) begin : g_held
        assign after_held[q][k] = held_valid[P][k] && goes_after(
            in_req[c].write, in_req[c].line, in_req[c].lines_minus_one, held_req[P][k].write,
            held_req[P][k].line
        );
      end

      assign after_new[q] = push[P] && goes_after(
          in_req[c].write, in_req[c].line, in_req[c].lines_minus_one, in_req[P].write, in_req[P].line
      ) &&
          (!in_req[c].write || (P < c));
      assign peer_count[q] = held_count[P];
      assign peer_pop[q] = pop[P];
    end

    hd_order_slice #(
        .WIDTH(REQ_W),
        .PEERS(PEERS)
    ) u_slice (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_valid     (in_valid[c]),
        .in_ready     (in_ready[c]),
        .in_data      (in_req[c]),
        .in_after_held(after_held),
        .in_after_new (after_new),
        .peer_count   (peer_count),
        .peer_pop     (peer_pop),
        .out_valid    (out_valid[c]),
        .out_ready    (out_ready[c]),
        .out_data     (slice_out),
        .held_valid   (held_valid[c]),
        .held_data    (slice_held),
        .count        (held_count[c])
    );

    assign out_req[c] = hd_mem_req_t'(slice_out);
    for (genvar k = 0; k < DEPTH; k++) begin : g_view
      assign held_req[c][k] = hd_mem_req_t'(slice_held[k]);
    end
  end

endmodule
