// =============================================================================
// hd_engine_cells.sv: residency, slot and reread state of the cells
// =============================================================================

module hd_engine_cells
  import hd_pkg::*;
#(
    localparam int COUNT_W   = $clog2(TASKS_PER_CELL + 1),
    localparam int POINTER_W = $clog2(TASKS_PER_CELL)
) (
    input logic clk,
    input logic rst_n,

    // Task queue
    input logic                           task_push,
    input logic [CELL_W-1:0]              task_cell,
    input logic                           task_reread,
    input logic                           task_alloc,
    input logic                           pop,
    input logic [CELL_W-1:0]              pop_cell,
    input logic [ CELLS-1:0][COUNT_W-1:0] queue_count,

    // Contexts and write-back results
    input logic              dlv_take,
    input logic [CELL_W-1:0] dlv_cell,
    input logic              dlv_reread,
    input logic              dlv_found,
    input logic              dlv_slot_valid,
    input logic [SLOT_W-1:0] dlv_slot,
    input logic              done_take,
    input logic [CELL_W-1:0] done_cell,
    input logic              done_slot_valid,
    input logic [SLOT_W-1:0] done_slot,
    input logic              snap_take,
    input logic [CELL_W-1:0] snap_cell,
    input logic              snap_ended,
    input logic [CELL_W-1:0] snap_ended_cell,

    // Lanes
    input logic [LANES-1:0][CELL_W-1:0] lane_cell,
    input logic [LANES-1:0]             lane_stash_clear,
    input logic [LANES-1:0]             lane_slot_write,
    input logic [LANES-1:0]             lane_slot_write_valid,
    input logic [LANES-1:0][SLOT_W-1:0] lane_slot_write_slot,
    input logic [LANES-1:0]             lane_fresh,
    input logic [LANES-1:0]             lane_reuse,

    // Cell state
    output logic [CELLS-1:0]                loaded,
    output logic [CELLS-1:0]                ended,
    output logic [CELLS-1:0]                slot_valid,
    output logic [CELLS-1:0][   SLOT_W-1:0] slot,
    output logic [CELLS-1:0]                created_stale,
    output logic [CELLS-1:0]                stash_valid,
    output logic [CELLS-1:0]                stash_found,
    output logic [CELLS-1:0]                stash_slot_valid,
    output logic [CELLS-1:0][   SLOT_W-1:0] stash_slot,
    output logic [CELLS-1:0]                reread_queued,
    output logic [CELLS-1:0][POINTER_W-1:0] reread_ahead
);

  logic [CELLS-1:0]             slot_dirty;

  logic [CELLS-1:0]             task_here;
  logic [CELLS-1:0]             pop_here;
  logic [CELLS-1:0]             done_here;
  logic [CELLS-1:0]             dlv_here;
  logic [CELLS-1:0]             snap_here;
  logic [CELLS-1:0]             clear_here;
  logic [CELLS-1:0]             lane_slot_here;
  logic [CELLS-1:0]             lane_slot_valid_here;
  logic [CELLS-1:0][SLOT_W-1:0] lane_slot_value;

  always_comb begin
    for (int index = 0; index < CELLS; index++) begin
      task_here[index] = task_push && (task_cell == CELL_W'(index));
      pop_here[index] = pop && (pop_cell == CELL_W'(index));
      done_here[index] = done_take && (done_cell == CELL_W'(index));
      dlv_here[index] = dlv_take && (dlv_cell == CELL_W'(index));
      snap_here[index] = snap_take && (snap_cell == CELL_W'(index));
      clear_here[index] = 1'b0;
      lane_slot_here[index] = 1'b0;
      lane_slot_valid_here[index] = 1'b0;
      lane_slot_value[index] = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_stash_clear[lane] && lane_cell[lane] == CELL_W'(index)) begin
          clear_here[index] = 1'b1;
        end
        if (lane_slot_write[lane] && lane_cell[lane] == CELL_W'(index)) begin
          lane_slot_here[index]       = 1'b1;
          lane_slot_valid_here[index] = lane_slot_write_valid[lane];
          lane_slot_value[index]      = lane_slot_write_slot[lane];
        end
      end
    end
  end

  // A task that opened its cell ends the previous residency, so the cell
  // waits for the new context. The delivery always comes after this task.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded        <= '0;
      slot_valid    <= '0;
      slot_dirty    <= '0;
      stash_valid   <= '0;
      stash_found   <= '0;
      reread_queued <= '0;
      reread_ahead  <= '0;
    end else begin
      for (int index = 0; index < CELLS; index++) begin
        // Contexts
        if (dlv_here[index]) begin
          if (dlv_reread) begin
            stash_valid[index] <= 1'b1;
            stash_found[index] <= dlv_found;
          end else begin
            loaded[index]     <= 1'b1;
            slot_valid[index] <= dlv_slot_valid;
            slot_dirty[index] <= 1'b0;
          end
        end

        // Reread ordering
        if (task_here[index] && task_reread) begin
          reread_queued[index] <= 1'b1;
          reread_ahead[index]  <= POINTER_W'(queue_count[index] - COUNT_W'(pop_here[index]));
        end else if (pop_here[index] && reread_ahead[index] != '0) begin
          reread_ahead[index] <= reread_ahead[index] - 1'b1;
        end
        if (clear_here[index]) begin
          stash_valid[index]   <= 1'b0;
          reread_queued[index] <= 1'b0;
        end

        // Slot owner; a reread result is newer than a write-back result that
        // was based on an earlier snapshot
        if (lane_slot_here[index]) begin
          slot_valid[index] <= lane_slot_valid_here[index];
          slot_dirty[index] <= 1'b1;
        end else if (done_here[index] && !slot_dirty[index]) begin
          slot_valid[index] <= done_slot_valid;
        end

        // Retirement
        if (task_here[index] && task_alloc) begin
          loaded[index]        <= 1'b0;
          stash_valid[index]   <= 1'b0;
          reread_queued[index] <= 1'b0;
        end
        if (snap_here[index]) begin
          slot_dirty[index] <= 1'b0;
        end
      end
    end
  end

  // A cell whose expired context went to a teardown snapshot stays ended
  // until its next residency or until a task replaces the context
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ended <= '0;
    end else begin
      for (int index = 0; index < CELLS; index++) begin
        if ((dlv_here[index] && !dlv_reread) || (task_here[index] && task_alloc)) begin
          ended[index] <= 1'b0;
        end
        for (int lane = 0; lane < LANES; lane++) begin
          if (lane_fresh[lane] && lane_cell[lane] == CELL_W'(index)) begin
            ended[index] <= 1'b0;
          end
        end
        if (snap_ended && snap_ended_cell == CELL_W'(index)) begin
          ended[index] <= 1'b1;
        end
      end
    end
  end

  // A context that took a reused slot holds a newer created than the key
  // line in HBM. The next snapshot carries the mark to the write-back.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      created_stale <= '0;
    end else begin
      for (int index = 0; index < CELLS; index++) begin
        if ((dlv_here[index] && !dlv_reread) || (task_here[index] && task_alloc) ||
            snap_here[index]) begin
          created_stale[index] <= 1'b0;
        end
        for (int lane = 0; lane < LANES; lane++) begin
          if (lane_reuse[lane] && lane_cell[lane] == CELL_W'(index)) begin
            created_stale[index] <= 1'b1;
          end
        end
      end
    end
  end

  // Slot values beside their valid bits
  always_ff @(posedge clk) begin
    for (int index = 0; index < CELLS; index++) begin
      if (dlv_here[index] && dlv_reread) begin
        stash_slot_valid[index] <= dlv_slot_valid;
        stash_slot[index]       <= dlv_slot;
      end
      if (dlv_here[index] && !dlv_reread) begin
        slot[index] <= dlv_slot;
      end else if (lane_slot_here[index]) begin
        slot[index] <= lane_slot_value[index];
      end else if (done_here[index] && !slot_dirty[index]) begin
        slot[index] <= done_slot;
      end
    end
  end

endmodule
