// =============================================================================
// hd_prio_enc.sv: lowest-index-first priority encoder
// =============================================================================

// A balanced tree of pairs, log2(N) mux levels deep. index is don't-care when
// found is low.
module hd_prio_enc #(
    parameter  int N           = 8,
    localparam int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic [          N-1:0] request,
    output logic [INDEX_WIDTH-1:0] index,
    output logic                   found
);

  localparam int LEAVES = 1 << INDEX_WIDTH;

  // Node 1 is the root, and node k has children 2k and 2k + 1
  logic                   node_found[1:2*LEAVES-1];
  logic [INDEX_WIDTH-1:0] node_index[1:2*LEAVES-1];

  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    if (leaf < N) begin : g_request
      assign node_found[LEAVES+leaf] = request[leaf];
    end else begin : g_pad
      assign node_found[LEAVES+leaf] = 1'b0;
    end
    assign node_index[LEAVES+leaf] = INDEX_WIDTH'(leaf);
  end

  for (genvar node = 1; node < LEAVES; node++) begin : g_node
    assign node_found[node] = node_found[2*node] || node_found[2*node+1];
    assign node_index[node] = node_found[2*node] ? node_index[2*node] : node_index[2*node+1];
  end

  assign found = node_found[1];
  assign index = node_index[1];

endmodule
