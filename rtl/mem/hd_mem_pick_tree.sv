// =============================================================================
// hd_mem_pick_tree.sv: lowest-first pick that carries each requester's data
// =============================================================================

// The data moves up the same tree as the index, so it arrives one mux after
// the pick instead of a whole select tree after the index.
module hd_mem_pick_tree #(
    parameter  int N           = 8,
    parameter  int WIDTH       = 1,
    localparam int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic [          N-1:0]            request,
    input  logic [          N-1:0][WIDTH-1:0] request_data,
    output logic                              found,
    output logic [INDEX_WIDTH-1:0]            index,
    output logic [      WIDTH-1:0]            data
);

  localparam int LEAVES = 1 << INDEX_WIDTH;

  typedef struct packed {
    logic [INDEX_WIDTH-1:0] index;
    logic [WIDTH-1:0]       data;
  } pick_t;

  // Node 1 is the root, and node k has children 2k and 2k + 1
  logic  node_found[1:2*LEAVES-1];
  pick_t node_pick [1:2*LEAVES-1];

  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    if (leaf < N) begin : g_request
      assign node_found[LEAVES+leaf] = request[leaf];
      assign node_pick[LEAVES+leaf]  = '{index: INDEX_WIDTH'(leaf), data: request_data[leaf]};
    end else begin : g_pad
      assign node_found[LEAVES+leaf] = 1'b0;
      assign node_pick[LEAVES+leaf]  = '{index: INDEX_WIDTH'(leaf), data: '0};
    end
  end

  for (genvar node = 1; node < LEAVES; node++) begin : g_node
    assign node_found[node] = node_found[2*node] || node_found[2*node+1];
    assign node_pick[node]  = node_found[2*node] ? node_pick[2*node] : node_pick[2*node+1];
  end

  assign found = node_found[1];
  assign index = node_pick[1].index;
  assign data  = node_pick[1].data;

endmodule
