// =============================================================================
// hd_order_slice.sv: two-entry request slice ordered against peer slices
// =============================================================================

// The owner names, for each request that enters, the peer entries that must
// leave before it: entries held by a peer (in_after_held, head first) and a
// peer's request entering in the same cycle (in_after_new). The slice turns
// them into a count of peer pops to wait for, and offers its head only when
// every count is zero. Waits are only ever on older entries, so slices never
// wait on each other in a circle. in_ready is a register and out_valid comes
// from registers, so no path crosses the slice.
module hd_order_slice #(
    parameter  int WIDTH   = 32,
    parameter  int PEERS   = 1,
    localparam int DEPTH   = 2,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // Requests in
    input  logic                                in_valid,
    output logic                                in_ready,
    input  logic [      WIDTH-1:0]              in_data,
    input  logic [      PEERS-1:0][  DEPTH-1:0] in_after_held,
    input  logic [      PEERS-1:0]              in_after_new,
    // Peer slices
    input  logic [      PEERS-1:0][COUNT_W-1:0] peer_count,
    input  logic [      PEERS-1:0]              peer_pop,
    // Requests out
    output logic                                out_valid,
    input  logic                                out_ready,
    output logic [      WIDTH-1:0]              out_data,
    // Held entries, head first
    output logic [      DEPTH-1:0]              held_valid,
    output logic [      DEPTH-1:0][  WIDTH-1:0] held_data,
    output logic [    COUNT_W-1:0]              count
);

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  logic [DEPTH-1:0][  WIDTH-1:0]              slot_data;
  logic [DEPTH-1:0][  PEERS-1:0][COUNT_W-1:0] slot_wait;
  logic                                       head;
  logic                                       tail;
  logic                                       push;
  logic                                       pop;
  logic [COUNT_W-1:0]                         count_next;
  logic [  PEERS-1:0][COUNT_W-1:0]            enter_wait;
  logic                                       head_waiting;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign tail = head ^ (count == COUNT_W'(1));
  assign count_next = count + COUNT_W'(push) - COUNT_W'(pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count    <= '0;
      head     <= 1'b0;
      in_ready <= 1'b0;
    end else begin
      count    <= count_next;
      head     <= head ^ pop;
      in_ready <= count_next != COUNT_W'(DEPTH);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      slot_data[tail] <= in_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Waits on peers
  // ---------------------------------------------------------------------------

  // A peer entry at position k leaves after k + 1 of its pops, and a peer
  // request entering now lands behind the peer's entries. A pop in this
  // cycle counts at once.
  always_comb begin
    for (int p = 0; p < PEERS; p++) begin
      if (in_after_new[p]) begin
        enter_wait[p] = peer_count[p] + 1'b1;
      end else if (in_after_held[p][1]) begin
        enter_wait[p] = COUNT_W'(2);
      end else if (in_after_held[p][0]) begin
        enter_wait[p] = COUNT_W'(1);
      end else begin
        enter_wait[p] = '0;
      end
      if (enter_wait[p] != '0 && peer_pop[p]) begin
        enter_wait[p] = enter_wait[p] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_wait <= '0;
    end else begin
      for (int s = 0; s < DEPTH; s++) begin
        for (int p = 0; p < PEERS; p++) begin
          if (push && (tail == 1'(s))) begin
            slot_wait[s][p] <= enter_wait[p];
          end else if (slot_wait[s][p] != '0 && peer_pop[p]) begin
            slot_wait[s][p] <= slot_wait[s][p] - 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign head_waiting = slot_wait[head] != '0;
  assign out_valid = (count != '0) && !head_waiting;
  assign out_data = slot_data[head];

  assign held_valid[0] = count != '0;
  assign held_valid[1] = count == COUNT_W'(DEPTH);
  assign held_data[0] = slot_data[head];
  assign held_data[1] = slot_data[!head];

endmodule
