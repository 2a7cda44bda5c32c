// =============================================================================
// hd_order_slice_chk.sv: ordered slice handshake and wait checker
// =============================================================================

module hd_order_slice_chk #(
    parameter  int WIDTH   = 32,
    parameter  int PEERS   = 1,
    localparam int DEPTH   = 2,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                in_valid,
    input logic                                in_ready,
    input logic [    PEERS-1:0][  DEPTH-1:0]   in_after_held,
    input logic [    PEERS-1:0]                in_after_new,
    input logic [    PEERS-1:0][COUNT_W-1:0]   peer_count,
    input logic                                out_valid,
    input logic                                out_ready,
    input logic [    WIDTH-1:0]                out_data,
    input logic [  COUNT_W-1:0]                count,
    input logic                                head,
    input logic [    DEPTH-1:0][  PEERS-1:0][COUNT_W-1:0] slot_wait
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------

  a_flags_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_ready, out_valid, count}))
  else $error("ordered slice flags are unknown");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("ordered slice holds more than two entries");

  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> count != COUNT_W'(DEPTH))
  else $error("in_ready while the slice is full");

  // in_ready is a register, so it rises one cycle after the reset
  a_ready_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && count != COUNT_W'(DEPTH) |-> in_ready)
  else $error("in_ready low with room in the slice");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(
      count + COUNT_W'(push) - COUNT_W'(pop)
  ))
  else $error("ordered slice lost or made an entry");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !out_valid)
  else $error("out_valid while empty");

  // ---------------------------------------------------------------------------
  // Waits
  // ---------------------------------------------------------------------------

  // The head is offered exactly when it waits on no peer
  a_head_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      count != '0 |-> out_valid == (slot_wait[head] == '0))
  else $error("head offered while waiting, or held back with no wait");

  for (genvar p = 0; p < PEERS; p++) begin : g_peer
    // A peer request that enters is a push into a slice with room
    a_new_has_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_after_new[p] |-> peer_count[p] < COUNT_W'(DEPTH))
    else $error("request follows a peer push into a full slice");

    a_head_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_after_held[p][0] |-> peer_count[p] != '0)
    else $error("request follows the head of an empty peer");

    a_second_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_after_held[p][1] |-> peer_count[p] == COUNT_W'(DEPTH))
    else $error("request follows a second peer entry that is not held");

    // A wait never outlasts the entries that the peer holds
    for (genvar s = 0; s < DEPTH; s++) begin : g_slot
      a_wait_bounded :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_wait[s][p] <= peer_count[p])
      else $error("slot %0d waits on more pops than peer %0d holds", s, p);
    end
  end

  // Once offered, the head stays until taken, with its data
  hd_hs_chk #(
      .WIDTH(WIDTH)
  ) u_out_hs_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_valid),
      .ready(out_ready),
      .data (out_data)
  );

endmodule

bind hd_order_slice hd_order_slice_chk #(
    .WIDTH(WIDTH),
    .PEERS(PEERS)
) u_order_slice_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (in_valid),
    .in_ready     (in_ready),
    .in_after_held(in_after_held),
    .in_after_new (in_after_new),
    .peer_count   (peer_count),
    .out_valid    (out_valid),
    .out_ready    (out_ready),
    .out_data     (out_data),
    .count        (count),
    .head         (head),
    .slot_wait    (slot_wait)
);
