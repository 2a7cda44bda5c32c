// =============================================================================
// hd_ret_room_chk.sv: push into a queue that must have room
// =============================================================================

module hd_ret_room_chk (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic room
);

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> room)
  else $error("push into a full queue");

endmodule

// The frame port's responses can't be refused, so the queues behind them are
// sized by the credit of the requests and must never be full on a push
bind hd_ret hd_ret_room_chk u_owner_room_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (frame_rd.req_valid && frame_rd.req_ready),
    .room (owner_room)
);

bind hd_ret_write hd_ret_room_chk u_tag_room_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (issue),
    .room (tag_room)
);

bind hd_ret_write hd_ret_room_chk u_beat_room_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (rd_rsp_valid),
    .room (beat_room)
);

bind hd_ret_align hd_ret_room_chk u_tag_room_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (issue),
    .room (tag_room)
);

bind hd_ret_align hd_ret_room_chk u_beat_room_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (rd_rsp_valid),
    .room (beat_room)
);
