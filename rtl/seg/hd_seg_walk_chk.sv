// =============================================================================
// hd_seg_walk_chk.sv: run walk assertions
// =============================================================================

module hd_seg_walk_chk
  import hd_pkg::*;
  import hd_seg_pkg::*;
#(
    localparam int WALK_W = $clog2(WALKS)
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              start,
    input logic [HOLDER_W-1:0]               start_holder,
    input logic [   WALKS-1:0]               lock_valid,
    input logic [   WALKS-1:0][HOLDER_W-1:0] lock_holder,
    input logic [    WALK_W:0]               count,
    input logic [  FRAMES_W:0]               frames_read,
    input logic                              looking,
    input logic                              beyond,
    input logic                              read,
    input logic                              read_grant,
    input logic                              write_free,
    input logic                              record_write,
    input logic                              next_write
);

  logic [WALKS-1:0] same_holder;

  always_comb begin
    for (int index = 0; index < WALKS; index++) begin
      same_holder[index] = lock_valid[index] && lock_holder[index] == start_holder;
    end
  end

  // Only holds of a run of at most 64 frames are walked
  assert property (@(posedge clk) disable iff (!rst_n) 32'(frames_read) <= MAX_HELD_FRAMES)
  else $error("a walk read more than %0d frames", MAX_HELD_FRAMES);

  // The run's first frame starts at or below the hold
  assert property (@(posedge clk) disable iff (!rst_n) looking && frames_read == 1 |-> !beyond)
  else $error("a walk found its hold in front of the run");

  assert property (@(posedge clk) disable iff (!rst_n) start |-> 32'(count) < WALKS)
  else $error("a hold left for a walk with the queue full");

  assert property (@(posedge clk) disable iff (!rst_n) start |-> same_holder == '0)
  else $error("a hold left for a walk on a holder already locked");

  assert property (@(posedge clk) disable iff (!rst_n) (record_write || next_write) |-> write_free)
  else $error("a walk wrote in a cycle that S4 writes");

  assert property (@(posedge clk) disable iff (!rst_n) read && !read_grant |=> read)
  else $error("a walk read was withdrawn before it was granted");

endmodule

bind hd_seg_walk hd_seg_walk_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (start),
    .start_holder(start_op.holder),
    .lock_valid  (lock_valid),
    .lock_holder (lock_holder),
    .count       (count),
    .frames_read (frames_read),
    .looking     (state == WALK_LOOK),
    .beyond      (beyond),
    .read        (read),
    .read_grant  (read_grant),
    .write_free  (write_free),
    .record_write(record_write),
    .next_write  (next_write)
);
