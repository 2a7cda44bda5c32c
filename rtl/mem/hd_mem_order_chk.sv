// =============================================================================
// hd_mem_order_chk.sv: line order of requests across the client slices
// =============================================================================

// The checker keeps its own copy of every slice, with the cycle in which each
// request was taken. A request that leaves for the arbiters must be the oldest
// of its client, and no other slice may still hold a write that it follows:
// an older write to its line, or to a line of its read, or one taken in the
// same cycle that comes first (any write for a read, a lower client's write
// for a write).
module hd_mem_order_chk
  import hd_pkg::*;
  import hd_mem_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic        [CLIENTS-1:0] in_valid,
    input logic        [CLIENTS-1:0] in_ready,
    input hd_mem_req_t [CLIENTS-1:0] in_req,
    input logic        [CLIENTS-1:0] out_valid,
    input logic        [CLIENTS-1:0] out_ready,
    input hd_mem_req_t [CLIENTS-1:0] out_req
);

  localparam int DEPTH = 2;
  localparam int STAMP_W = 32;

  typedef struct packed {
    logic [STAMP_W-1:0]         stamp;
    logic                       write;
    logic [HBM_LINE_ADDR_W-1:0] line;
    logic [1:0]                 lines_minus_one;
  } entry_t;

  entry_t [CLIENTS-1:0][DEPTH-1:0] copy;
  logic   [CLIENTS-1:0][      1:0] copy_count;
  logic   [STAMP_W-1:0]            now;
  logic   [CLIENTS-1:0]            push;
  logic   [CLIENTS-1:0]            pop;
  logic   [CLIENTS-1:0]            head_match;
  logic   [CLIENTS-1:0]            blocked;
  logic   [CLIENTS-1:0]            overfull;

  assign push = in_valid & in_ready;
  assign pop  = out_valid & out_ready;

  // A write at line w lies in a read of lines r .. r + n when w - r <= n.
  // The stamps are for comes_first.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic touches(entry_t request, entry_t older);
    logic [HBM_LINE_ADDR_W-1:0] distance;
    distance = older.line - request.line;
    if (!older.write) return 1'b0;
    if (request.write) return older.line == request.line;
    return distance <= HBM_LINE_ADDR_W'(request.lines_minus_one);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic comes_first(logic [STAMP_W-1:0] request_stamp, logic request_write,
                                       int client, logic [STAMP_W-1:0] older_stamp, int other);
    if (older_stamp < request_stamp) return 1'b1;
    if (older_stamp > request_stamp) return 1'b0;
    return !request_write || (other < client);
  endfunction

  // ---------------------------------------------------------------------------
  // Copies of the slices
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now        <= '0;
      copy_count <= '0;
    end else begin
      now <= now + 1'b1;
      for (int c = 0; c < CLIENTS; c++) begin
        entry_t entry;
        logic [1:0] count;
        count = copy_count[c];
        if (pop[c] && count != '0) begin
          copy[c][0] <= copy[c][1];
          count = count - 1'b1;
        end
        if (push[c]) begin
          entry.stamp = now;
          entry.write = in_req[c].write;
          entry.line = in_req[c].line;
          entry.lines_minus_one = in_req[c].lines_minus_one;
          if (count == 2'd0) copy[c][0] <= entry;
          else copy[c][1] <= entry;
          count = count + 1'b1;
        end
        copy_count[c] <= count;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rules at the arbiters
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      head_match[c] = copy_count[c] != '0 && copy[c][0].write == out_req[c].write &&
          copy[c][0].line == out_req[c].line &&
          copy[c][0].lines_minus_one == out_req[c].lines_minus_one;
      overfull[c] = copy_count[c] > 2'd2;
      blocked[c] = 1'b0;
      for (int other = 0; other < CLIENTS; other++) begin
        for (int k = 0; k < DEPTH; k++) begin
          if (other != c && k < int'(copy_count[other]) && copy_count[c] != '0 &&
              touches(copy[c][0], copy[other][k]) &&
              comes_first(
                  copy[c][0].stamp, copy[c][0].write, c, copy[other][k].stamp, other
              )) begin
            blocked[c] = 1'b1;
          end
        end
      end
    end
  end

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    a_oldest_leaves :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid[c] |-> head_match[c])
    else $error("client %0d offers a request that is not its oldest", c);

    a_line_order :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid[c] |-> !blocked[c])
    else $error("client %0d offers a request ahead of an older write to its line", c);

    a_copy_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) !overfull[c])
    else $error("client %0d holds more than two requests", c);
  end

endmodule

bind hd_mem_order hd_mem_order_chk u_order_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_req   (in_req),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_req  (out_req)
);
